# Macro columns for a unit laid out with MACRO_PLACEMENT_TCL
#
# The fakeram macros have every pin on their left edge. We place them in
# back-to-back pairs, the left one as is and the right one mirrored, so that
# every pin faces a channel of standard cell rows. Pairs are stacked into
# columns and the channels share the width that is left. A channel narrower
# than MIN_CHANNEL stops the floorplan, because rows under about 14 um beside
# a macro get no taps.

set min_channel 18.0
set stack_gap 4.0

set block [ord::get_db_block]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set core [$block getCoreArea]
set core_lx [expr { [$core xMin] / $dbu }]
set core_ly [expr { [$core yMin] / $dbu }]
set core_w [expr { ([$core xMax] - [$core xMin]) / $dbu }]
set core_h [expr { ([$core yMax] - [$core yMin]) / $dbu }]

# Macros in name order, so that the tiles of one RAM stay together
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
if { [llength $macros] == 0 } {
  error "macro_columns.tcl: the design has no macros"
}

proc macro_size { inst dbu } {
  set master [$inst getMaster]
  return [list [expr { [$master getWidth] / $dbu }] [expr { [$master getHeight] / $dbu }]]
}

# Pairs, each as wide as its two macros and as tall as the taller
set pairs {}
for { set i 0 } { $i < [llength $macros] } { incr i 2 } {
  set left [lindex $macros $i 1]
  set right [expr { $i + 1 < [llength $macros] ? [lindex $macros [expr { $i + 1 }] 1] : "" }]
  lassign [macro_size $left $dbu] left_width height
  set width $left_width
  if { $right ne "" } {
    lassign [macro_size $right $dbu] right_width right_height
    set width [expr { $width + $stack_gap + $right_width }]
    set height [expr { max($height, $right_height) }]
  }
  lappend pairs [list $left $right $left_width $width $height]
}

# Columns filled from the bottom
set columns {}
set column {}
set used 0.0
foreach pair $pairs {
  set height [lindex $pair 4]
  if { [llength $column] && $used + $height > $core_h } {
    lappend columns $column
    set column {}
    set used 0.0
  }
  if { $height > $core_h } {
    error "macro_columns.tcl: a macro pair of [format %.1f $height] um is taller than the core"
  }
  lappend column $pair
  set used [expr { $used + $height + $stack_gap }]
}
lappend columns $column

# Each column is as wide as its widest pair
set column_widths {}
set macro_width 0.0
foreach column $columns {
  set widest 0.0
  foreach pair $column {
    set widest [expr { max($widest, [lindex $pair 3]) }]
  }
  lappend column_widths $widest
  set macro_width [expr { $macro_width + $widest }]
}
set channel [expr { ($core_w - $macro_width) / ([llength $columns] + 1) }]
if { $channel < $min_channel } {
  error [format "macro_columns.tcl: %d columns leave channels of %.1f um, less than %.1f um" \
    [llength $columns] $channel $min_channel]
}
puts [format "Macro columns: %d macros in %d columns, channels of %.1f um" \
  [llength $macros] [llength $columns] $channel]

# Placement grid
# A macro goes down on a placement site in x, and in y where its pins meet
# the tracks of their layer. A pin between two tracks has no access point
# that the router can reach, and the router then searches ever larger boxes
# for a path until the machine runs out of memory.
set site_width [expr { [[lindex [$block getRows] 0] getSpacing] / $dbu }]
proc snap { value step } {
  return [expr { floor($value / $step + 1e-6) * $step }]
}

proc pin_track_y { inst block dbu y } {
  set master [$inst getMaster]
  foreach mterm [$master getMTerms] {
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if { $layer eq "NULL" || [$layer getDirection] ne "HORIZONTAL" } {
          continue
        }
        set grid [$block findTrackGrid $layer]
        set tracks [$grid getGridY]
        set origin [lindex $tracks 0]
        set pitch [expr { [lindex $tracks 1] - [lindex $tracks 0] }]
        set center [expr { ([$box yMin] + [$box yMax]) / 2 }]
        set target [expr { round($y * $dbu) + $center - $origin }]
        set steps [expr { ($target + $pitch - 1) / $pitch }]
        return [expr { ($steps * $pitch + $origin - $center) / $dbu }]
      }
    }
  }
  error "macro_columns.tcl: [$inst getName] has no pin on a horizontal layer"
}

set x [expr { $core_lx + $channel }]
foreach column $columns widest $column_widths {
  set y $core_ly
  foreach pair $column {
    lassign $pair left right left_width width height
    set y [pin_track_y $left $block $dbu $y]
    if { $y + $height > $core_ly + $core_h } {
      error "macro_columns.tcl: a column of [llength $column] pairs does not fit the core"
    }
    set left_x [snap $x $site_width]
    $left setOrient R0
    $left setLocation [expr { round($left_x * $dbu) }] [expr { round($y * $dbu) }]
    $left setPlacementStatus FIRM
    if { $right ne "" } {
      if { [pin_track_y $right $block $dbu $y] != $y } {
        error "macro_columns.tcl: the pins of [$right getName] miss the tracks beside its pair"
      }
      set right_x [snap [expr { $x + $left_width + $stack_gap }] $site_width]
      $right setOrient MY
      $right setLocation [expr { round($right_x * $dbu) }] [expr { round($y * $dbu) }]
      $right setPlacementStatus FIRM
    }
    set y [expr { $y + $height + $stack_gap }]
  }
  set x [expr { $x + $widest + $channel }]
}
