rtl/common/kgw_fifo_chk.sv
rtl/common/kgw_rr_arb_chk.sv
rtl/common/kgw_ram_chk.sv
