kgw_pkg_small.sv
kgw_can_egress_pkg_small.sv
kgw_ram_1r1w.sv
kgw_can_egress_free.sv
kgw_can_egress_keys.sv
kgw_can_egress_tree.sv
kgw_can_egress_queue.sv
kgw_can_egress_backlog.sv
kgw_can_egress_channel.sv
kgw_can_egress_channel_formal.sv
