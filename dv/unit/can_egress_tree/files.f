-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
-f rtl/kgw_macros_sim.f
rtl/can_egress/kgw_can_egress_pkg.sv
rtl/can_egress/kgw_can_egress_free.sv
rtl/can_egress/kgw_can_egress_free_chk.sv
rtl/can_egress/kgw_can_egress_keys.sv
rtl/can_egress/kgw_can_egress_keys_chk.sv
rtl/can_egress/kgw_can_egress_tree.sv
rtl/can_egress/kgw_can_egress_tree_chk.sv
+incdir+dv/unit/common
dv/unit/can_egress_tree/tb_can_egress_tree.sv
