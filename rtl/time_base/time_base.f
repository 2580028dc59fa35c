rtl/time_base/kgw_time_base_pkg.sv
rtl/time_base/kgw_time_scale.sv
rtl/time_base/kgw_time_pulse.sv
rtl/time_base/kgw_time_base_regs.sv
rtl/time_base/kgw_time_base.sv
