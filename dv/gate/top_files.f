rtl/pkg/kgw_pkg.sv
+incdir+dv/top
dv/top/pcap_writer.sv
dv/top/can_bus.sv
dv/top/mac_link.sv
dv/top/host_bfm.sv
dv/top/ref_model.sv
dv/top/rx_model.sv
dv/top/ref_host.sv
dv/top/scoreboard.sv
dv/top/review_cover.sv
dv/top/tb_top.sv
