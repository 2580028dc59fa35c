# Clock tree figures of a unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_cts.odb 4_cts.sdc
estimate_parasitics -placement

set report_path [file join $::env(REPORTS_DIR) 4_clock_tree.rpt]

# Take the first data input after rst_n
# rst_n is wired to a block port in every unit and counts from the ideal edge,
# while the input after it is driven inside the block.
set first_input [lindex [delete_from_list [all_inputs] [get_ports {clk rst_n}]] 0]

# Write the insertion delay of every sink, then the hold path of one input
# with the clock at the reference flip-flop, at each corner
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner -digits 1 > $report_path.$corner.latency
  report_checks -path_delay min -from $first_input -scenes $corner \
    -format full_clock_expanded -digits 1 > $report_path.$corner.input
}

set report [open $report_path w]
foreach corner $::env(CORNERS) {
  foreach part {latency input} {
    set part_file [open $report_path.$corner.$part]
    puts $report "corner $corner $part"
    puts -nonewline $report [read $part_file]
    close $part_file
    file delete $report_path.$corner.$part
  }
}
close $report
puts "clock tree: figures written to $report_path"
