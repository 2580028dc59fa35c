rtl/host_port/kgw_host_port_chk.sv
