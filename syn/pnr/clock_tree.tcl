# Clock tree figures of a unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_cts.odb 4_cts.sdc
estimate_parasitics -placement

set report_path [file join $::env(REPORTS_DIR) 4_clock_tree.rpt]

# Take the first interface input that has a hold path
# Every interface port of a unit is driven inside the block and counts from the
# reference flip-flop, while a plain port can be wired to a block port.
set first_input {}
foreach input [delete_from_list [all_inputs] [get_ports clk]] {
  if {[string first . [get_full_name $input]] < 0} {
    continue
  }
  if {[llength [find_timing_paths -path_delay min -from $input]] > 0} {
    set first_input $input
    break
  }
}
if {[llength $first_input] == 0} {
  error "clock tree: no interface input has a hold path"
}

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
