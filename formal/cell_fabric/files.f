kgw_pkg.sv
kgw_fabric_src_if.sv
kgw_fabric_sink_if.sv
kgw_fifo.sv
kgw_rr_arb.sv
kgw_cell_fabric.sv
kgw_cell_fabric_formal.sv
