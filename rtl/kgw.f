-f rtl/common/common.f
rtl/pkg/kgw_pkg.sv
rtl/if/kgw_buf_if.sv
rtl/if/kgw_csr_if.sv
rtl/if/kgw_cycle_if.sv
rtl/if/kgw_fabric_sink_if.sv
rtl/if/kgw_fabric_src_if.sv
rtl/if/kgw_frer_gen_if.sv
rtl/if/kgw_frer_rec_if.sv
rtl/if/kgw_stat_if.sv
rtl/if/kgw_table_if.sv
rtl/if/kgw_time_if.sv
-f rtl/time_base/time_base.f
-f rtl/regs/regs.f
-f rtl/stats/stats.f
-f rtl/can_ingress/can_ingress.f
-f rtl/buf_mgr/buf_mgr.f
-f rtl/cell_fabric/cell_fabric.f
-f rtl/packer/packer.f
-f rtl/frer/frer.f
-f rtl/egress_sched/egress_sched.f
-f rtl/eth_ingress/eth_ingress.f
-f rtl/unpacker/unpacker.f
-f rtl/can_egress/can_egress.f
-f rtl/host_port/host_port.f
rtl/top/kgw_top.sv
