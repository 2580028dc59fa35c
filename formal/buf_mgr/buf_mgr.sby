[tasks]
free_list
admission
ownership
reach

[options]
free_list: mode prove
free_list: depth 4
admission: mode bmc
admission: depth 36
ownership: mode bmc
ownership: depth 36
reach: mode cover
reach: vcd off
reach: depth 48
timeout 600

[engines]
smtbmc bitwuzla

[script]
free_list: exec -expect-return 0 -- sh small_pkg.sh kgw_pkg.sv kgw_pkg_small.sv NUM_CELLS=8 CELL_W=3 CELL_COUNT_W=5
~free_list: exec -expect-return 0 -- sh small_pkg.sh kgw_pkg.sv kgw_pkg_small.sv NUM_CELLS=16 CELL_W=4 CELL_COUNT_W=6 NUM_ACCOUNTS=3 ACCOUNT_W=2
free_list: read_slang -DPROVE_FREE_LIST --top kgw_buf_mgr_free_list_formal -f files.f
ownership: read_slang -DPROVE_OWNERSHIP --top kgw_buf_mgr_formal -f files.f
admission: read_slang -DPROVE_ADMISSION --top kgw_buf_mgr_formal -f files.f
reach: read_slang -DREACH --top kgw_buf_mgr_formal -f files.f
free_list: prep -top kgw_buf_mgr_free_list_formal
~free_list: prep -top kgw_buf_mgr_formal
memory_map
opt -full

[files]
files.f
../common/small_pkg.sh
../../rtl/pkg/kgw_pkg.sv
../../rtl/if/kgw_csr_if.sv
../../rtl/if/kgw_table_if.sv
../../rtl/if/kgw_buf_if.sv
../../rtl/common/kgw_ram_sp.sv
../../rtl/common/kgw_ram_1r1w.sv
../../rtl/common/kgw_fifo.sv
../../rtl/common/kgw_rr_arb.sv
../../rtl/buf_mgr/kgw_buf_mgr_free_list.sv
../../rtl/buf_mgr/kgw_buf_mgr_account.sv
../../rtl/buf_mgr/kgw_buf_mgr_cell_ram.sv
../../rtl/buf_mgr/kgw_buf_mgr_link_ram.sv
../../rtl/buf_mgr/kgw_buf_mgr.sv
kgw_buf_mgr_formal.sv
kgw_buf_mgr_free_list_formal.sv
