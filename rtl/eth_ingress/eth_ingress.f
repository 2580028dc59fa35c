rtl/eth_ingress/kgw_eth_ingress_pkg.sv
rtl/eth_ingress/kgw_eth_ingress_rx.sv
rtl/eth_ingress/kgw_eth_ingress_lookup.sv
rtl/eth_ingress/kgw_eth_ingress_meter.sv
rtl/eth_ingress/kgw_eth_ingress_verdict.sv
rtl/eth_ingress/kgw_eth_ingress_drain.sv
rtl/eth_ingress/kgw_eth_ingress.sv
