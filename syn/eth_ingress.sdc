# Ethernet ingress alone

source [file join [file dirname [info script]] constraints.sdc]

# Time bus driven by registers of the top
# In kgw_top the time bus comes straight from the time base's registers, so the
# meter and the receive contexts get the clock less that register and the fan-out
# across the units. These inputs keep 20 % of the period for the outside instead
# of 40 %.
set registered_max [expr {0.2 * $clock_period}]
set_input_delay -clock clk -max $registered_max [get_ports {time_bus*}]
