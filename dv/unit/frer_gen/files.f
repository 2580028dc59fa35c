-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_frer_gen_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/frer/frer_gen.f
-f rtl/frer/frer_gen_chk.f
+incdir+dv/unit/common
dv/unit/frer_gen/tb_frer_gen.sv
