`verilator_config

// Cover properties in these files are still counted

// Testbench
coverage_off -file "dv/*"

// Bound checkers, verification code that is not taped out
coverage_off -file "rtl/*_chk.sv"

// Memory macro models, which layout replaces with the macros
coverage_off -file "rtl/macros/*"
