-f rtl/kgw_common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_buf_if.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_cycle_if.sv
rtl/if/kgw_fabric_sink_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_table_if.sv
rtl/if/kgw_time_if.sv
-f rtl/kgw_macros_sim.f
-f rtl/egress_sched/egress_sched.f
-f rtl/egress_sched/egress_sched_chk.f
+incdir+dv/unit/egress_sched
dv/unit/egress_sched/tb_egress_sched.sv
