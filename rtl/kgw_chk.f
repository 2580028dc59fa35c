-f rtl/common/common_chk.f
-f rtl/time_base/time_base_chk.f
-f rtl/regs/regs_chk.f
-f rtl/stats/stats_chk.f
-f rtl/can_ingress/can_ingress_chk.f
-f rtl/buf_mgr/buf_mgr_chk.f
-f rtl/cell_fabric/cell_fabric_chk.f
-f rtl/packer/packer_chk.f
-f rtl/frer/frer_chk.f
-f rtl/egress_sched/egress_sched_chk.f
-f rtl/eth_ingress/eth_ingress_chk.f
-f rtl/unpacker/unpacker_chk.f
-f rtl/can_egress/can_egress_chk.f
-f rtl/host_port/host_port_chk.f
