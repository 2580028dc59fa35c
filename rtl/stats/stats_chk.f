rtl/stats/kgw_stats_chk.sv
