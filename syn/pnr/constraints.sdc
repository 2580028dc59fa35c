# Khondalite-GW unit constraints for layout

# Clock
set clock_period 3000.0
create_clock -name clk -period $clock_period [get_ports clk]

# Port budget
# The logic outside a unit takes at most 40 % of the period on every port, as at
# the ports of the block.
set outside_max [expr {0.4 * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

# Input and output delays
set_input_delay -clock clk -max $outside_max $data_inputs
set_output_delay -clock clk -max $outside_max $data_outputs

# Hold budget of a register on the same clock tree
# Inside kgw_top every unit port is driven or captured by a register on the
# same clock tree as the unit's own registers. The minimum delays therefore
# count from the clock at one of the unit's own flip-flops, which is the ideal
# edge before the clock tree and the tree's insertion delay at each corner
# after it. An input arrives one clock to Q after that clock and an output must
# hold one hold time past it (DFFHQNx1 at the fast corner). Synthesis times no
# hold, so it keeps the ideal edge.
set tree_clock_to_q 34.0
set tree_hold 14.0
set tree_register {}
if {!([info exists pre_placement_timing] && $pre_placement_timing)} {
  set tree_register [lindex [get_pins -quiet -filter "name == CLK" \
    [all_registers -edge_triggered -clock_pins]] 0]
}
if {[llength $tree_register] > 0} {
  set_input_delay -clock clk -min $tree_clock_to_q -reference_pin $tree_register $data_inputs
  set_output_delay -clock clk -min [expr {-$tree_hold}] -reference_pin $tree_register $data_outputs
} else {
  set_input_delay -clock clk -min $tree_clock_to_q $data_inputs
  set_output_delay -clock clk -min [expr {-$tree_hold}] $data_outputs
}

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
