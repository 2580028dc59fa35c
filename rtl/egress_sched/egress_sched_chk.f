rtl/egress_sched/kgw_egress_sched_chk.sv
