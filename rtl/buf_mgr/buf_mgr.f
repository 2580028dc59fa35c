rtl/buf_mgr/kgw_buf_mgr_free_list.sv
rtl/buf_mgr/kgw_buf_mgr_account.sv
rtl/buf_mgr/kgw_buf_mgr_cell_ram.sv
rtl/buf_mgr/kgw_buf_mgr_link_ram.sv
rtl/buf_mgr/kgw_buf_mgr.sv
