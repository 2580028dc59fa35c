-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_table_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_time_if.sv
rtl/if/kgw_frer_gen_if.sv
rtl/if/kgw_frer_rec_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/frer/frer.f
-f rtl/frer/frer_chk.f
+incdir+dv/unit/common
+incdir+dv/unit/frer
dv/unit/frer/tb_frer.sv
