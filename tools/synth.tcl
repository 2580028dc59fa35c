# Synthesis at the slow corner

# Read the settings given by tools/synth.mk
set settings [dict create {*}$argv]
foreach key {top files sdc reset out libs lefs dont_use threads keep} {
  if {![dict exists $settings $key]} {
    puts "synth: setting $key is missing"
    exit 3
  }
}
set out [dict get $settings out]
file mkdir $out
puts "synth: top [dict get $settings top] from [dict get $settings files]"

# Read the cell and macro libraries
# The standard cells come first because the first library sets the units (ps).
set_thread_count [dict get $settings threads]
foreach lib [dict get $settings libs] {
  read_liberty $lib
}
foreach lef [dict get $settings lefs] {
  read_lef $lef
}
set_dont_use [dict get $settings dont_use]

# Name the synchronous reset
set_reset_inputs [dict get $settings reset]

# Keep every register in its written polarity for the equivalence check
set_design_rules -same_polarity

# Expand a file list and the lists that it names
proc list_sources {list_file} {
  set sources {}
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$|#.*$} $line {} line
    lappend words {*}$line
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      lappend sources {*}[list_sources [lindex $words $index]]
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      error "synth: option $word in $list_file is not handled"
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# Keep modules apart for the report by unit, if asked
set keep [dict get $settings keep]
if {[llength $keep] > 0} {
  puts "synth: keeping hierarchy ($keep)"
  set_keep_hierarchy {*}$keep
}

# Read the design and constraints
set sources [list_sources [dict get $settings files]]
puts "synth: [llength $sources] source files"
read_rtl -top [dict get $settings top] {*}$sources
puts "synth: reading [dict get $settings sdc]"
# Tell the constraints that no placement exists yet
set ::pre_placement_timing 1
read_sdc [dict get $settings sdc]

# Synthesize, keeping the stages for the equivalence check if asked
puts "synth: synthesizing"
if {[dict exists $settings stages] && [dict get $settings stages] ne ""} {
  set stages [dict get $settings stages]
  file delete -force $stages
  puts "synth: stages kept in $stages"
  synthesize -stages $stages
} else {
  synthesize
}
write_netlist $out/netlist.v
puts "synth: netlist written to $out/netlist.v"

# Write the word-level reference for the equivalence check, if asked
if {[dict exists $settings reference] && [dict get $settings reference] ne ""} {
  set reference [dict get $settings reference]
  write_reference -findings $reference.findings $reference
  puts "synth: reference written to $reference"
}

# Write the reports
# Reports time against the SDC clock, even where synthesis had relaxed it.
report_worst_slack -max -digits 1 -as_given > $out/worst_slack.rpt
report_tns -max -digits 1 -as_given > $out/tns.rpt
report_checks -path_count 10 -format end -digits 1 -as_given > $out/endpoints.rpt
report_checks -path_count 10 -digits 1 -as_given > $out/paths.rpt
# List every endpoint within the margin, so that paths near the clock show beside the worst
report_checks -path_count 50000 -slack_max 250 -format end -digits 1 -as_given > $out/margin.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
report_design_area > $out/area.rpt
report_cell_usage -flat > $out/cells.rpt
if {[llength $keep] > 0} {
  report_cell_usage > $out/cells_hier.rpt
}
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
puts "synth: reports written to $out"
