rtl/common/kgw_hash.sv
rtl/common/kgw_rr_arb.sv
rtl/common/kgw_fifo.sv
rtl/common/kgw_ram_sp.sv
rtl/common/kgw_ram_1r1w.sv
