[tasks]
order
offer
giveback
reach

[options]
order: mode bmc
order: depth 20
offer: mode bmc
offer: depth 18
giveback: mode bmc
giveback: depth 20
reach: mode cover
reach: depth 24
timeout 600

[engines]
order: abc bmc3
offer: abc bmc3
giveback: abc bmc3
reach: smtbmc bitwuzla

[script]
exec -expect-return 0 -- sh small_pkg.sh kgw_can_egress_pkg.sv kgw_can_egress_pkg_small.sv QUEUE_DEPTH=2 QUEUED_W=2
order: read_slang -DPROVE_ORDER --top kgw_can_egress_queue_formal -f files.f
offer: read_slang -DPROVE_OFFER --top kgw_can_egress_queue_formal -f files.f
giveback: read_slang -DPROVE_GIVEBACK --top kgw_can_egress_queue_formal -f files.f
reach: read_slang -DREACH --top kgw_can_egress_queue_formal -f files.f
prep -top kgw_can_egress_queue_formal
opt -full

[files]
files.f
../common/small_pkg.sh
../../rtl/pkg/kgw_pkg.sv
../../rtl/can_egress/kgw_can_egress_pkg.sv
../../rtl/can_egress/kgw_can_egress_queue.sv
kgw_can_egress_queue_formal.sv
