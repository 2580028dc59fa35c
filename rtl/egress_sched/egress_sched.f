rtl/egress_sched/kgw_egress_sched_pkg.sv
rtl/egress_sched/kgw_egress_sched_divider.sv
rtl/egress_sched/kgw_egress_sched_timer.sv
rtl/egress_sched/kgw_egress_sched_gate_list.sv
rtl/egress_sched/kgw_egress_sched_window.sv
rtl/egress_sched/kgw_egress_sched_queues.sv
rtl/egress_sched/kgw_egress_sched_stage.sv
rtl/egress_sched/kgw_egress_sched_cells.sv
rtl/egress_sched/kgw_egress_sched_select.sv
rtl/egress_sched/kgw_egress_sched_tx.sv
rtl/egress_sched/kgw_egress_sched_drop.sv
rtl/egress_sched/kgw_egress_sched_regs.sv
rtl/egress_sched/kgw_egress_sched.sv
