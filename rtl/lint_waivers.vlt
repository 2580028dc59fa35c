`verilator_config

// The package holds the specification's constants for every unit and for the testbench,
// so a build of part of the design leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kgw_pkg.sv"
