[tasks]
once
reach

[options]
once: mode prove
once: depth 6
reach: mode cover
reach: vcd off
reach: depth 40
timeout 600

[engines]
once: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
exec -expect-return 0 -- sh small_pkg.sh kgw_pkg.sv kgw_pkg_small.sv NUM_STREAMS=4 STREAM_W=2
once: read_slang -DPROVE_ONCE --top kgw_frer_formal -f files.f
reach: read_slang -DREACH --top kgw_frer_formal -f files.f
prep -top kgw_frer_formal
memory_map
opt -full

[files]
files.f
../common/small_pkg.sh
../../rtl/pkg/kgw_pkg.sv
../../rtl/frer/kgw_frer_pkg.sv
../../rtl/if/kgw_csr_if.sv
../../rtl/if/kgw_table_if.sv
../../rtl/if/kgw_stat_if.sv
../../rtl/if/kgw_time_if.sv
../../rtl/if/kgw_frer_gen_if.sv
../../rtl/if/kgw_frer_rec_if.sv
../../rtl/common/kgw_ram_1r1w.sv
../../rtl/common/kgw_fifo.sv
../../rtl/common/kgw_rr_arb.sv
../../rtl/frer/kgw_frer_gen.sv
../../rtl/frer/kgw_frer_eval.sv
../../rtl/frer/kgw_frer_events.sv
../../rtl/frer/kgw_frer.sv
kgw_frer_formal.sv
