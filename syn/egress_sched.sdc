# Egress scheduler alone

source [file join [file dirname [info script]] constraints.sdc]

# Inputs driven by registers of the top
# In kgw_top the time bus comes straight from the time base's registers and
# operational from a register of the top. The unit then gets the clock less
# that register and the fan-out across the units, so these inputs keep 20 %
# of the period for the outside instead of 40 %.
set registered_max [expr {0.2 * $clock_period}]
set registered_inputs [get_ports {time_bus* operational}]
set_input_delay -clock clk -max $registered_max $registered_inputs
