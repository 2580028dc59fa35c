rtl/stats/kgw_stats.sv
