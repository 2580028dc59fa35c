rtl/can_egress/kgw_can_egress_pkg.sv
rtl/can_egress/kgw_can_egress_free.sv
rtl/can_egress/kgw_can_egress_keys.sv
rtl/can_egress/kgw_can_egress_tree.sv
rtl/can_egress/kgw_can_egress_queue.sv
rtl/can_egress/kgw_can_egress_backlog.sv
rtl/can_egress/kgw_can_egress_channel.sv
rtl/can_egress/kgw_can_egress_buffer.sv
rtl/can_egress/kgw_can_egress.sv
