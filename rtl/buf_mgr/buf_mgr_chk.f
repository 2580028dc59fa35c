rtl/buf_mgr/kgw_buf_mgr_chk.sv
