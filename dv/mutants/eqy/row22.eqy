# Row 22: the writer's next-copy loop starting past the last channel

[gold]
read_slang --top kgw_can_ingress_writer_flat {gold}/rtl/pkg/kgw_pkg.sv {gold}/rtl/can_ingress/kgw_can_ingress_pkg.sv {gold}/rtl/if/kgw_buf_if.sv {gold}/rtl/common/kgw_fifo.sv {gold}/rtl/can_ingress/kgw_can_ingress_writer.sv {proofs}/kgw_can_ingress_writer_flat.sv
prep -top kgw_can_ingress_writer_flat
memory_map
opt -full

[gate]
read_slang --top kgw_can_ingress_writer_flat {gate}/rtl/pkg/kgw_pkg.sv {gate}/rtl/can_ingress/kgw_can_ingress_pkg.sv {gate}/rtl/if/kgw_buf_if.sv {gate}/rtl/common/kgw_fifo.sv {gate}/rtl/can_ingress/kgw_can_ingress_writer.sv {proofs}/kgw_can_ingress_writer_flat.sv
prep -top kgw_can_ingress_writer_flat
memory_map
opt -full

# The faulty loop may pick channel 6 or 7 when only the stream copy is left. The copy channel
# register then differs but is read only for local copies, so these signals are compared
# through the outputs they drive and not one by one.
[match kgw_can_ingress_writer_flat]
gold-nomatch u_writer.next_channel
gold-nomatch u_writer.copy_channel
gold-nomatch u_writer.copy_stream
gold-nomatch u_writer.start_copy
gold-nomatch *egress_desc*

[strategy sat]
use sat
depth 10

[strategy pdr]
use sby
engine abc pdr
