# Memory macros in columns

# Every macro has its signal pins on one long edge. The columns stand back to
# back in pairs and are turned so that each pin edge faces a channel of cells,
# never another macro.
set block [ord::get_db_block]
set core [$block getCoreArea]

# Read the settings
proc macro_setting {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}
set edge_margin [ord::microns_to_dbu [macro_setting MACRO_COLUMN_MARGIN 10]]
set stack_gap [ord::microns_to_dbu [macro_setting MACRO_COLUMN_GAP 1]]
set back_gap [ord::microns_to_dbu [macro_setting MACRO_COLUMN_BACK_GAP 1]]

# Collect the macros, kept together by master and name
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [[$inst getMaster] getName] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 -dictionary $macros]
set macros [lsort -index 0 $macros]
puts "macro_place: [llength $macros] macros"

# Pin edge of each master, left or right in R0
proc pin_edge {inst} {
  set master [$inst getMaster]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$mterm getBBox]
    if {[$box xMin] < [$master getWidth] - [$box xMax]} {
      return left
    }
    return right
  }
  return left
}

# Fill the columns from the bottom up
set height_limit [expr {[$core dy] - 2 * $edge_margin}]
set columns {}
set column {}
set used 0
foreach entry $macros {
  set inst [lindex $entry 2]
  set height [[$inst getMaster] getHeight]
  if {[llength $column] > 0 && $used + $stack_gap + $height > $height_limit} {
    lappend columns $column
    set column {}
    set used 0
  }
  if {[llength $column] > 0} {
    set used [expr {$used + $stack_gap}]
  }
  lappend column $inst
  set used [expr {$used + $height}]
}
if {[llength $column] > 0} {
  lappend columns $column
}

# Measure the columns and pair them
set widths {}
set heights {}
foreach column $columns {
  set width 0
  set height [expr {([llength $column] - 1) * $stack_gap}]
  foreach inst $column {
    set width [expr {max($width, [[$inst getMaster] getWidth])}]
    set height [expr {$height + [[$inst getMaster] getHeight]}]
  }
  lappend widths $width
  lappend heights $height
}
set pairs {}
set count [llength $columns]
for {set index 0} {$index < $count} {incr index 2} {
  if {$index + 1 < $count} {
    lappend pairs [list $index [expr {$index + 1}]]
  } else {
    lappend pairs [list $index]
  }
}

# Share the free width among the channels
# A channel stands left of each pair, and half a channel at the right edge
# of the core, so the pins of the last column keep a channel too.
set macro_width 0
foreach pair $pairs {
  foreach index $pair {
    set macro_width [expr {$macro_width + [lindex $widths $index]}]
  }
  if {[llength $pair] == 2} {
    set macro_width [expr {$macro_width + $back_gap}]
  }
}
set channel [expr {int(([$core dx] - $macro_width) / ([llength $pairs] + 0.5))}]
if {$channel <= 0 || [llength $columns] == 0 || [lindex $heights 0] > $height_limit} {
  puts "macro_place: the macros do not fit the core in columns"
  exit 1
}
puts [format "macro_place: %d columns in %d pairs, channels of %.2f um" \
  [llength $columns] [llength $pairs] [ord::dbu_to_microns $channel]]

# Place each column, centred in the core height
set x [expr {[$core xMin] + $channel}]
foreach pair $pairs {
  foreach index $pair side {left right} {
    if {$index eq ""} {
      continue
    }
    set width [lindex $widths $index]
    set y [expr {[$core yMin] + ([$core dy] - [lindex $heights $index]) / 2}]
    foreach inst [lindex $columns $index] {
      set master [$inst getMaster]
      set orientation [expr {[pin_edge $inst] eq $side ? "R0" : "MY"}]

      # Align the pin edge with the column's outer edge
      if {$side eq "left"} {
        set left $x
      } else {
        set left [expr {$x + $width - [$master getWidth]}]
      }
      place_macro -macro_name [$inst getName] \
        -location [list [ord::dbu_to_microns $left] [ord::dbu_to_microns $y]] \
        -orientation $orientation
      $inst setPlacementStatus FIRM
      set y [expr {$y + [$master getHeight] + $stack_gap}]
    }
    set x [expr {$x + $width + $back_gap}]
  }
  set x [expr {$x - $back_gap + $channel}]
}

# Keep cells off each macro by its halo
# The macro placer finds every macro fixed and skips, so it sets no halos.
lassign [macro_setting MACRO_PLACE_HALO {5 5}] halo_x halo_y
set halo_x [ord::microns_to_dbu $halo_x]
set halo_y [ord::microns_to_dbu $halo_y]
foreach entry $macros {
  set inst [lindex $entry 2]
  set box [$inst getBBox]
  set blockage [odb::dbBlockage_create $block \
    [expr {[$box xMin] - $halo_x}] [expr {[$box yMin] - $halo_y}] \
    [expr {[$box xMax] + $halo_x}] [expr {[$box yMax] + $halo_y}] $inst]
  $blockage setSoft
}
