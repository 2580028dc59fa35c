rtl/can_egress/kgw_can_egress_chk.sv
