kgw_pkg_small.sv
kgw_egress_sched_pkg.sv
kgw_ram_1r1w_hold.sv
kgw_egress_sched_gate_list.sv
kgw_egress_sched_hold_formal.sv
