-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_stat_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/stats/stats.f
-f rtl/stats/stats_chk.f
dv/unit/stats/tb_stats.sv
