kgw_pkg_small.sv
kgw_frer_pkg.sv
kgw_csr_if.sv
kgw_table_if.sv
kgw_stat_if.sv
kgw_time_if.sv
kgw_frer_gen_if.sv
kgw_frer_rec_if.sv
kgw_ram_1r1w.sv
kgw_fifo.sv
kgw_rr_arb.sv
kgw_frer_gen.sv
kgw_frer_eval.sv
kgw_frer_events.sv
kgw_frer.sv
kgw_frer_formal.sv
