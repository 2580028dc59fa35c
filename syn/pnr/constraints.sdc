# Khondalite-GW unit constraints for layout

# Clock
set clock_period 3000.0
create_clock -name clk -period $clock_period [get_ports clk]

# Port budget
# The logic outside a unit takes at most 40 % of the period on every port, as at
# the ports of the block. The shortest path outside the block is 50 ps, as in the
# block's constraints.
set outside_max [expr {0.4 * $clock_period}]
set outside_min 50.0

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

# Input and output delays
set_input_delay -clock clk -max $outside_max $data_inputs
set_output_delay -clock clk -max $outside_max $data_outputs

# Unit ports wired to block ports
# Each unit's ports that kgw_top connects straight to its own ports, by the
# unit's top, as port patterns. rst_n reaches every unit. A port behind a
# register of the top is not listed. The registers unit's timestamp report
# source (irq_sources bit 13) is, because a gate of the top forms it from
# host_out_tready.
set block_ports {
  kgw_buf_mgr      {rst_n}
  kgw_can_egress   {rst_n can_tx_*}
  kgw_can_ingress  {rst_n can_rx_*}
  kgw_cell_fabric  {rst_n}
  kgw_egress_sched {rst_n tx_express_* tx_preempt_* hold_request}
  kgw_eth_ingress  {rst_n rx_express_* rx_preempt_*}
  kgw_frer         {rst_n}
  kgw_host_port    {rst_n host_in_* host_out_*}
  kgw_packer       {rst_n}
  kgw_regs         {rst_n apb_* irq {irq_sources[13]}}
  kgw_stats        {rst_n}
  kgw_time_base    {rst_n time_ns* pulse_out}
  kgw_unpacker     {rst_n}
}

# Look up the unit
# The layout's timer gives the design's name, and synthesis gives an object
# whose name get_name returns.
set unit_top [current_design]
if {![dict exists $block_ports $unit_top]} {
  set unit_top [get_name $unit_top]
}
if {![dict exists $block_ports $unit_top]} {
  error "constraints: $unit_top has no list of block ports"
}

# Split the block ports by direction
set block_inputs {}
set block_outputs {}
foreach pattern [dict get $block_ports $unit_top] {
  set matched [get_ports -quiet $pattern]
  if {[llength $matched] == 0} {
    error "constraints: no port of $unit_top matches $pattern"
  }
  set block_inputs [concat $block_inputs [delete_from_list $matched [all_outputs]]]
  set block_outputs [concat $block_outputs [delete_from_list $matched [all_inputs]]]
}
set tree_inputs [delete_from_list $data_inputs $block_inputs]
set tree_outputs [delete_from_list $data_outputs $block_outputs]
puts "constraints: $unit_top has [llength $block_inputs] input and\
  [llength $block_outputs] output bits wired to block ports"

# Hold budget of a block port
# A unit port wired to a block port sees the outside of the block, so it takes
# the block's minimum delays from the ideal edge at both corners, and the
# registers behind it keep the whole insertion delay of the tree against them.
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk -min $outside_min $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -min $outside_min $block_outputs
}

# Hold budget of a register on the same clock tree
# Every other unit port is driven or captured inside kgw_top by a register on
# the same clock tree as the unit's own registers. Its minimum delays therefore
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
  set_input_delay -clock clk -min $tree_clock_to_q -reference_pin $tree_register $tree_inputs
  set_output_delay -clock clk -min [expr {-$tree_hold}] -reference_pin $tree_register $tree_outputs
} else {
  set_input_delay -clock clk -min $tree_clock_to_q $tree_inputs
  set_output_delay -clock clk -min [expr {-$tree_hold}] $tree_outputs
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
