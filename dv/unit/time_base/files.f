-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_time_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/time_base/time_base.f
-f rtl/time_base/time_base_chk.f
dv/unit/time_base/tb_time_base.sv
