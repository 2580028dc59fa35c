`verilator_config

// The package holds the specification's constants for every unit and for the testbench,
// so a build of part of the design leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kgw_pkg.sv"

// Ethernet ingress and the host port are not in the top yet, so their input ports and the
// gate states they would read have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kgw_top.sv" -match "*'eth_rx_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kgw_top.sv" -match "*'host_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kgw_top.sv" -match "*'gate_state'*"

// The PTP view of the time is carried for the PTP timestamp service, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_time_if.sv" -match "*'fraction'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_time_if.sv" -match "*'seconds'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_time_if.sv" -match "*'nanos'*"

// No unit in the top uses the buffer manager's link port, which is kept for queue chaining.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_buf_if.sv" -match "*'link_*"

// Recovery replies have no reader while no receive context is in the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_frer_rec_if.sv"
