# Row 22: the writer's next-copy loop starting past the stream copy
# The clean writer and its faulty copy start from one state, are reset in the first clock and
# must then agree at every output. The miter also asserts that their registers agree, which
# makes the claim inductive.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top kgw_can_ingress_writer_miter {gold}/rtl/pkg/kgw_pkg.sv {gold}/rtl/can_ingress/kgw_can_ingress_pkg.sv {gold}/rtl/if/kgw_buf_if.sv {gold}/rtl/common/kgw_fifo.sv {gold}/rtl/can_ingress/kgw_can_ingress_writer.sv {gate_file} {proofs}/kgw_can_ingress_writer_miter.sv
prep -top kgw_can_ingress_writer_miter
memory_map
techmap
# Let every x, such as the fault's read past copies_left, take any value in every clock
setundef -anyseq
opt -fast
