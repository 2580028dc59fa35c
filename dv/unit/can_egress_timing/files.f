-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_time_if.sv
rtl/if/kgw_fabric_sink_if.sv
rtl/if/kgw_buf_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/can_egress/can_egress.f
-f rtl/can_egress/can_egress_chk.f
+incdir+dv/unit/common
dv/unit/can_egress_timing/tb_can_egress_timing.sv
