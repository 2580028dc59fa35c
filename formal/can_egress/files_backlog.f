kgw_pkg_small.sv
kgw_can_egress_pkg_small.sv
kgw_can_egress_queue.sv
kgw_can_egress_backlog.sv
kgw_can_egress_channel.sv
kgw_can_egress_channel_formal.sv
