`verilator_config

// The package holds the specification's constants for every unit and for the testbench,
// so a build of part of the design leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kgw_pkg.sv"

// No unit reads the time fraction, which the time base keeps for its own counting.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_time_if.sv" -match "*'fraction'*"

// No unit in the top uses the buffer manager's link port, which is kept for queue chaining.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_buf_if.sv" -match "*'link_*"

// Recovery replies have no reader while no receive context is in the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_frer_rec_if.sv"
