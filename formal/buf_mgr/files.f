kgw_pkg_small.sv
kgw_csr_if.sv
kgw_table_if.sv
kgw_buf_if.sv
kgw_ram_sp.sv
kgw_ram_1r1w.sv
kgw_fifo.sv
kgw_rr_arb.sv
kgw_buf_mgr_free_list.sv
kgw_buf_mgr_account.sv
kgw_buf_mgr_cell_ram.sv
kgw_buf_mgr_link_ram.sv
kgw_buf_mgr.sv
kgw_buf_mgr_formal.sv
kgw_buf_mgr_free_list_formal.sv
