# Khondalite-GW unit constraints for layout

# Clock
set clock_period 3000.0
create_clock -name clk -period $clock_period [get_ports clk]

# Port budget
# The logic outside a unit takes at most 40 % of the period on every port, as at
# the ports of the block. The minimum of 50 ps stands for the shortest outside
# path and is what the hold check at the fast corner sees.
set outside_max [expr {0.4 * $clock_period}]
set outside_min 50.0

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

# Input delays
set_input_delay -clock clk -max $outside_max $data_inputs
set_input_delay -clock clk -min $outside_min $data_inputs

# Output delays
set_output_delay -clock clk -max $outside_max $data_outputs
set_output_delay -clock clk -min $outside_min $data_outputs

# Inputs driven by registers of the top
# In kgw_top the time bus comes straight from the time base's registers and
# operational from a register of the top, so these inputs keep 20 % of the
# period for the outside instead of 40 %.
set registered_max [expr {0.2 * $clock_period}]
set registered_ports [get_ports -quiet {time_bus* operational}]
if {[llength $registered_ports] > 0} {
  # The time base drives the time bus, so leave out its outputs
  set registered_inputs [delete_from_list $registered_ports [all_outputs]]
  if {[llength $registered_inputs] > 0} {
    set_input_delay -clock clk -max $registered_max $registered_inputs
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 $data_outputs

# Reset before placement
# The synchronous reset has no buffer tree until layout, so synthesis times the
# data paths only. Layout reads these constraints without pre_placement_timing
# and times the reset like any other input.
if {[info exists pre_placement_timing] && $pre_placement_timing} {
  set_false_path -from [get_ports rst_n]
}
