`verilator_config

// Every client ties off its link requests, so the answers of the buffer manager's link port have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/kgw_buf_if.sv" -match "*'link_*"

// The init sweep bound is read by the checkers and testbenches only, so the build without checkers leaves it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kgw_pkg.sv" -match "*'INIT_SWEEP_CYCLES'*"

// The queue entries are assembled for the CAN egress checker only, so the build without checkers leaves them unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/can_egress/kgw_can_egress_queue.sv" -match "*'store_q'*"
