# Row 27: the event collection loop running one index past the last channel
# The six channel stores are left out as black boxes, since the fault is outside them and
# their ports are compared.

[gold]
read_slang --keep-hierarchy --top kgw_can_egress_flat {gold}/rtl/pkg/kgw_pkg.sv {gold}/rtl/can_egress/kgw_can_egress_pkg.sv {gold}/rtl/if/kgw_csr_if.sv {gold}/rtl/if/kgw_stat_if.sv {gold}/rtl/if/kgw_time_if.sv {gold}/rtl/if/kgw_fabric_sink_if.sv {gold}/rtl/if/kgw_buf_if.sv {gold}/rtl/common/kgw_rr_arb.sv {gold}/rtl/common/kgw_fifo.sv {gold}/rtl/can_egress/kgw_can_egress_channel.sv {gold}/rtl/can_egress/kgw_can_egress.sv {proofs}/kgw_can_egress_flat.sv
blackbox kgw_can_egress_channel*
prep -top kgw_can_egress_flat
memory_map
opt -full

[gate]
read_slang --keep-hierarchy --top kgw_can_egress_flat {gate}/rtl/pkg/kgw_pkg.sv {gate}/rtl/can_egress/kgw_can_egress_pkg.sv {gate}/rtl/if/kgw_csr_if.sv {gate}/rtl/if/kgw_stat_if.sv {gate}/rtl/if/kgw_time_if.sv {gate}/rtl/if/kgw_fabric_sink_if.sv {gate}/rtl/if/kgw_buf_if.sv {gate}/rtl/common/kgw_rr_arb.sv {gate}/rtl/common/kgw_fifo.sv {gate}/rtl/can_egress/kgw_can_egress_channel.sv {gate}/rtl/can_egress/kgw_can_egress.sv {proofs}/kgw_can_egress_flat.sv
blackbox kgw_can_egress_channel*
prep -top kgw_can_egress_flat
memory_map
opt -full

[strategy sat]
use sat
depth 10

[strategy pdr]
use sby
engine abc pdr
