rtl/host_port/kgw_host_port_pkg.sv
rtl/host_port/kgw_host_port_ingress.sv
rtl/host_port/kgw_host_port_sender.sv
rtl/host_port/kgw_host_port_reports.sv
rtl/host_port/kgw_host_port_egress.sv
rtl/host_port/kgw_host_port.sv
