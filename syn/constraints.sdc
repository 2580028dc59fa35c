# Khondalite-GW constraints

# Clock
set clock_period 3000.0
create_clock -name clk -period $clock_period [get_ports clk]

# Port budget
# The logic outside the block takes at most 40 % of the period on every port,
# so the block keeps 60 % for its own input and output paths. The minimum of
# 50 ps stands for the shortest outside path. Synthesis times no hold, and
# layout times it with the unit constraints, which give this minimum to every
# unit port wired to a port of the block.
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

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 $data_outputs

# Reset before placement
# The synchronous reset reaches every register and the CAN receive ready outputs, and it has
# no buffer tree until layout, so synthesis times the data paths only. Layout times the
# reset with the unit constraints, like any other block input.
if {[info exists pre_placement_timing] && $pre_placement_timing} {
  set_false_path -from [get_ports rst_n]
}
