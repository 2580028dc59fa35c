rtl/can_egress/kgw_can_egress_chk.sv
rtl/can_egress/kgw_can_egress_free_chk.sv
rtl/can_egress/kgw_can_egress_keys_chk.sv
rtl/can_egress/kgw_can_egress_tree_chk.sv
