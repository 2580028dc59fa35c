[tasks]
ownership
tracking
bound
reach

[options]
ownership: mode prove
tracking: mode prove
tracking: depth 8
bound: mode bmc
bound: depth 16
reach: mode cover
reach: vcd off
reach: depth 24
timeout 280

[engines]
ownership: abc pdr
tracking: smtbmc bitwuzla
bound: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
ownership: read_slang -DPROVE_OWNERSHIP -DPROVE_BOUND --top kgw_cell_fabric_formal -f files.f
tracking: read_slang -DPROVE_TRACKING --top kgw_cell_fabric_formal -f files.f
bound: read_slang -DPROVE_BOUND --top kgw_cell_fabric_formal -f files.f
reach: read_slang -DREACH --top kgw_cell_fabric_formal -f files.f
prep -top kgw_cell_fabric_formal
memory_map
opt -full

[files]
files.f
../../rtl/pkg/kgw_pkg.sv
../../rtl/if/kgw_fabric_src_if.sv
../../rtl/if/kgw_fabric_sink_if.sv
../../rtl/common/kgw_fifo.sv
../../rtl/common/kgw_rr_arb.sv
../../rtl/cell_fabric/kgw_cell_fabric.sv
kgw_cell_fabric_formal.sv
