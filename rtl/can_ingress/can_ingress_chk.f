rtl/can_ingress/kgw_can_ingress_chk.sv
