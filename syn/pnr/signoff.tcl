# Sign-off figures of a routed unit

set report_path [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_path w]
puts $report "design $::env(DESIGN_NAME)"

# Write worst and total negative slack by corner and check
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set worst_paths [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $worst_paths] == 0} {
      puts $report "slack $corner $check none"
      continue
    }
    set worst [get_property [lindex $worst_paths 0] slack]
    foreach path $worst_paths {
      set worst [expr {min($worst, [get_property $path slack])}]
    }
    set total 0.0
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -scenes $corner \
                    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      set slack [get_property $path slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    puts $report [format "slack %s %s worst %.1f total %.1f failing %d" \
      $corner $check $worst $total $failing]
  }
}

# Count signal nets with and without wires
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"

# Count placed cells
set cells 0
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isFiller] && [[$instance getMaster] getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "end"
close $report
puts "signoff: figures written to $report_path"
