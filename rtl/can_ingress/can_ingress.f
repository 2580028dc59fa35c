rtl/can_ingress/kgw_can_ingress_pkg.sv
rtl/can_ingress/kgw_can_ingress_intake.sv
rtl/can_ingress/kgw_can_ingress_dispatch.sv
rtl/can_ingress/kgw_can_ingress_table_port.sv
rtl/can_ingress/kgw_can_ingress_classify.sv
rtl/can_ingress/kgw_can_ingress_policer.sv
rtl/can_ingress/kgw_can_ingress_writer.sv
rtl/can_ingress/kgw_can_ingress_sender.sv
rtl/can_ingress/kgw_can_ingress_stats.sv
rtl/can_ingress/kgw_can_ingress_csr.sv
rtl/can_ingress/kgw_can_ingress.sv
