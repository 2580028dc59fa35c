[tasks]
order queue
offer queue
giveback queue
reach queue
backlog channel
backlog_reach channel
tree8 tree
tree16 tree
tree_reach tree

[options]
order: mode bmc
order: depth 20
offer: mode bmc
offer: depth 18
giveback: mode bmc
giveback: depth 20
reach: mode cover
reach: vcd off
reach: depth 24
backlog: mode bmc
backlog: depth 27
backlog_reach: mode cover
backlog_reach: depth 32
backlog_reach: vcd off
tree8: mode prove
tree8: depth 12
tree16: mode prove
tree16: depth 9
tree_reach: mode cover
tree_reach: depth 24
tree_reach: vcd off
timeout 600

[engines]
order: abc bmc3
offer: abc bmc3
giveback: abc bmc3
reach: smtbmc bitwuzla
backlog: abc bmc3
backlog_reach: smtbmc bitwuzla
tree: smtbmc bitwuzla

[script]
queue: exec -expect-return 0 -- sh small_pkg.sh kgw_can_egress_pkg.sv kgw_can_egress_pkg_small.sv QUEUE_DEPTH=2 QUEUED_W=2
channel: exec -expect-return 0 -- sh small_pkg.sh kgw_pkg.sv kgw_pkg_small.sv TIME_W=8 CELL_W=4
channel: exec -expect-return 0 -- sh small_pkg.sh kgw_can_egress_pkg.sv kgw_can_egress_pkg_small.sv QUEUE_DEPTH=2 QUEUED_W=2 BACKLOG_W=3 SLOTS=4 SLOT_W=2 KEY_ENTRIES=8 KEY_INDEX_W=3 KEY_COUNT_W=4 GIVEBACK_MARGIN_NS=8
order: read_slang -DPROVE_ORDER --top kgw_can_egress_queue_formal -f files.f
offer: read_slang -DPROVE_OFFER --top kgw_can_egress_queue_formal -f files.f
giveback: read_slang -DPROVE_GIVEBACK --top kgw_can_egress_queue_formal -f files.f
reach: read_slang -DREACH --top kgw_can_egress_queue_formal -f files.f
backlog: read_slang -DPROVE_BACKLOG --top kgw_can_egress_channel_formal -f files_backlog.f
backlog_reach: read_slang -DREACH --top kgw_can_egress_channel_formal -f files_backlog.f
queue: prep -top kgw_can_egress_queue_formal
channel: prep -top kgw_can_egress_channel_formal
channel: setundef -init -zero
tree: exec -expect-return 0 -- sh small_pkg.sh kgw_pkg.sv kgw_pkg_small.sv TIME_W=8
tree8: read_slang -DPROVE_TREE --top kgw_can_egress_tree_formal -f files_tree.f
tree16: read_slang -DPROVE_TREE -DTREE_16 --top kgw_can_egress_tree_formal -f files_tree.f
tree_reach: read_slang -DREACH --top kgw_can_egress_tree_formal -f files_tree.f
tree: prep -top kgw_can_egress_tree_formal
tree: memory_map
opt -full

[files]
files.f
files_backlog.f
files_tree.f
../common/small_pkg.sh
../../rtl/pkg/kgw_pkg.sv
../../rtl/can_egress/kgw_can_egress_pkg.sv
../../rtl/common/kgw_ram_1r1w.sv
../../rtl/can_egress/kgw_can_egress_free.sv
../../rtl/can_egress/kgw_can_egress_keys.sv
../../rtl/can_egress/kgw_can_egress_tree.sv
../../rtl/can_egress/kgw_can_egress_queue.sv
../../rtl/can_egress/kgw_can_egress_backlog.sv
../../rtl/can_egress/kgw_can_egress_channel.sv
kgw_can_egress_queue_formal.sv
kgw_can_egress_channel_formal.sv
kgw_can_egress_tree_formal.sv
