rtl/time_base/kgw_time_base_chk.sv
