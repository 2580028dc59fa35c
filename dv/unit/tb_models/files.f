dv/top/pcap_writer.sv
dv/top/can_bus.sv
dv/top/mac_link.sv
dv/top/host_bfm.sv
dv/unit/tb_models/loopbacks.sv
dv/unit/tb_models/tb_models.sv
