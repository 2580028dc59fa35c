kgw_pkg_small.sv
kgw_ram_1r1w.sv
kgw_can_egress_tree.sv
kgw_can_egress_tree_formal.sv
