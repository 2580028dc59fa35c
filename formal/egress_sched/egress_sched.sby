[tasks]
express whole
hold hold_list hold_check
hold_short hold_list hold_check
reach whole
hold_reach hold_list

[options]
express: mode bmc
express: depth 12
hold_check: mode bmc
hold_list: depth 16
hold_reach: mode cover
hold_reach: vcd off
reach: mode cover
reach: vcd off
reach: depth 12
timeout 600

[engines]
express: abc bmc3
hold_list: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
hold_list: exec -expect-return 0 -- sh small_pkg.sh kgw_pkg.sv kgw_pkg_small.sv TIME_W=12
express: read_slang -DPROVE_EXPRESS --top kgw_egress_sched_formal -f files.f
hold: read_slang --top kgw_egress_sched_hold_formal -f files_hold.f
hold_short: read_slang -DSHORT_ADVANCE --top kgw_egress_sched_hold_formal -f files_hold.f
reach: read_slang -DREACH --top kgw_egress_sched_formal -f files.f
hold_reach: read_slang -DREACH --top kgw_egress_sched_hold_formal -f files_hold.f
whole: prep -top kgw_egress_sched_formal
hold_list: prep -top kgw_egress_sched_hold_formal
memory_map
opt -full

[files]
files.f
files_hold.f
../common/small_pkg.sh
../../rtl/pkg/kgw_pkg.sv
../../rtl/egress_sched/kgw_egress_sched_pkg.sv
../../rtl/common/kgw_fifo.sv
../../rtl/common/kgw_rr_arb.sv
kgw_ram_1r1w_small.sv
kgw_ram_1r1w_hold.sv
../../rtl/egress_sched/kgw_egress_sched_gate_list.sv
../../rtl/egress_sched/kgw_egress_sched_select.sv
kgw_egress_sched_formal.sv
kgw_egress_sched_hold_formal.sv
