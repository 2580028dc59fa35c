rtl/eth_ingress/kgw_eth_ingress_chk.sv
