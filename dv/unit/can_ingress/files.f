-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_table_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_time_if.sv
rtl/if/kgw_fabric_src_if.sv
rtl/if/kgw_buf_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/can_ingress/can_ingress.f
-f rtl/can_ingress/can_ingress_chk.f
+incdir+dv/unit/can_ingress
dv/unit/can_ingress/can_ingress_tb_if.sv
dv/unit/can_ingress/can_ingress_tb_pkg.sv
dv/unit/can_ingress/tb_can_ingress.sv
