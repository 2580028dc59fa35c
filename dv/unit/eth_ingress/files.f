-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_table_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_time_if.sv
rtl/if/kgw_fabric_src_if.sv
rtl/if/kgw_buf_if.sv
rtl/if/kgw_frer_rec_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/eth_ingress/eth_ingress.f
-f rtl/eth_ingress/eth_ingress_chk.f
+incdir+dv/unit/common
+incdir+dv/unit/eth_ingress
dv/unit/eth_ingress/tb_eth_ingress.sv
