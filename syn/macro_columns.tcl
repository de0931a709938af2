# Macros stand in columns, each with a channel of standard cells on its left. The fakeram and
# fakeregfile macros have all signal pins on their left edge, as M4 squares on the track pitch, so
# every macro stays R0 with its pins facing its channel, and is placed with its pin centres on the
# M4 tracks.
#
# The macro's own M4 power straps end 0.048 um from the pin edge, and are wide enough to ask for
# 0.072 um, so no via may land on a pin or reach past its inner edge. The pin centres therefore lie
# half an M5 pitch off the M5 tracks, and the nearest M3 track passes 0.003 um outside each pin's
# outer edge, where the router puts its access point. Columns whose M3 tracks crossed the pins kept
# hundreds of violations at their pins, and columns placed as here few or none.

set block [ord::get_db_block]
set tech [ord::get_db_tech]

# space between macros stacked in a column
set stack_gap [ord::microns_to_dbu 1.0]

# smallest channel that the pin escapes of a column are given
set min_channel [ord::microns_to_dbu 10.0]

proc track_grid {block tech layer axis} {
  set grid [$block findTrackGrid [$tech findLayer $layer]]
  if {$axis eq "x"} {
    lassign [$grid getGridPatternX 0] origin count step
  } else {
    lassign [$grid getGridPatternY 0] origin count step
  }
  return [list $origin $step]
}

# lowest value at or above $value that puts $offset on the grid
proc snap_up {value offset grid} {
  lassign $grid origin step
  set phase [expr {($value + $offset - $origin) % $step}]
  if {$phase == 0} {
    return $value
  }
  return [expr {$value + $step - $phase}]
}

# centre and half width of the first signal pin, from the macro's lower left corner in R0
proc pin_centre {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "M4"} {
          return [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}] \
            [expr {([$box xMax] - [$box xMin]) / 2}]]
        }
      }
    }
  }
  error "macro [$master getName] has no signal pin on M4"
}

# highest x at or below $left that puts the pin centre half an M5 pitch off the M5 tracks and the
# nearest M3 track just outside the pin's outer edge
proc pin_x_place {left pin_x pin_half grid_x grid_x3 clearance step} {
  lassign $grid_x origin pitch
  lassign $grid_x3 origin3 pitch3
  for {set x $left} {$x > $left - $pitch * $pitch3} {incr x -$step} {
    set centre [expr {$x + $pin_x}]
    if {($centre - $origin) % $pitch == $pitch / 2
        && ($centre - $pin_half - $clearance - $origin3) % $pitch3 == 0} {
      return $x
    }
  }
  error "no macro origin near [ord::dbu_to_microns $left] um meets both track grids"
}

set named {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend named [list [$inst getName] $inst]
  }
}
set macros [lmap entry [lsort -dictionary -index 0 $named] { lindex $entry 1 }]
if {[llength $macros] == 0} {
  return
}

foreach inst $macros {
  set master [$inst getMaster]
  lassign [pin_centre $master] pin_x pin_y
  if {$pin_x > [$master getWidth] / 2} {
    error "macro [$master getName] has its pins on the right edge"
  }
}

# the tallest macros first, each size in name order, and a new column where the core height
# is full
set macros [lsort -decreasing -command {apply {{a b} {
  expr {[[$a getMaster] getHeight] - [[$b getMaster] getHeight]}
}}} $macros]
set core [$block getCoreArea]
set core_width [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]

set grid_y [track_grid $block $tech M4 y]
set grid_x [track_grid $block $tech M5 x]
set grid_x3 [track_grid $block $tech M3 x]
set clearance [ord::microns_to_dbu 0.003]
set step [ord::microns_to_dbu 0.001]

# With MACRO_ROWS set to a channel width in microns, the macros stand in rows instead, each R0
# with a channel of at least that width on its left, and as many to a row as the core width
# holds. A row shares the width left over among its channels, and the rows share the height left
# over among the gaps between them and at the core edges. Rows let the buses of wide macros cross
# them on M5 and M7, where a column is crossed on M6 alone.
if {[info exists ::env(MACRO_ROWS)] && $::env(MACRO_ROWS) ne ""} {
  set row_channel [ord::microns_to_dbu $::env(MACRO_ROWS)]
  set rows {}
  set row {}
  set used 0
  foreach inst $macros {
    set width [[$inst getMaster] getWidth]
    if {[llength $row] > 0 && $used + $row_channel + $width > $core_width} {
      lappend rows $row
      set row {}
      set used 0
    }
    lappend row $inst
    set used [expr {$used + $row_channel + $width}]
  }
  lappend rows $row

  set heights [lmap row $rows {
    tcl::mathfunc::max 0 {*}[lmap inst $row { [$inst getMaster] getHeight }]
  }]
  set gap [expr {($core_height - [tcl::mathop::+ {*}$heights]) / ([llength $rows] + 1)}]
  if {$gap < $stack_gap} {
    error "[llength $macros] macros in [llength $rows] rows do not fit the core height"
  }

  set y [$core yMin]
  foreach row $rows height $heights {
    set y [expr {$y + $gap}]
    set row_width [tcl::mathop::+ {*}[lmap inst $row { [$inst getMaster] getWidth }]]
    set channel [expr {($core_width - $row_width) / [llength $row]}]
    set left [$core xMin]
    foreach inst $row {
      set master [$inst getMaster]
      lassign [pin_centre $master] pin_x pin_y pin_half
      set left [expr {$left + $channel}]
      set x [pin_x_place $left $pin_x $pin_half $grid_x $grid_x3 $clearance $step]
      set row_y [snap_up $y $pin_y $grid_y]
      if {$row_y + [$master getHeight] > [$core yMax] || $x + [$master getWidth] > [$core xMax]} {
        error "macro row of [$inst getName] does not fit the core"
      }
      $inst setOrient R0
      $inst setLocation $x $row_y
      $inst setPlacementStatus FIRM
      set left [expr {$left + [$master getWidth]}]
    }
    set y [expr {$y + $height}]
  }
  puts "macro rows: [llength $macros] macros in [llength $rows] rows, gaps of\
    [ord::dbu_to_microns $gap] um"
  return
}

set stacks {}
set stack {}
set used 0
foreach inst $macros {
  set height [[$inst getMaster] getHeight]
  if {$height > $core_height} {
    error "core height [ord::dbu_to_microns $core_height] um is below the macro height"
  }
  if {[llength $stack] > 0 && $used + $stack_gap + $height > $core_height} {
    lappend stacks $stack
    set stack {}
    set used 0
  }
  set used [expr {$used + ([llength $stack] > 0 ? $stack_gap : 0) + $height}]
  lappend stack $inst
}
lappend stacks $stack

set columns [llength $stacks]
set widths [lmap stack $stacks {
  tcl::mathfunc::max 0 {*}[lmap inst $stack { [$inst getMaster] getWidth }]
}]
set channel [expr {($core_width - [tcl::mathop::+ {*}$widths]) / $columns}]
if {$channel < $min_channel} {
  error "[llength $macros] macros in $columns columns leave channels of\
    [ord::dbu_to_microns $channel] um, below [ord::dbu_to_microns $min_channel] um"
}

# Every column stays R0, with its pins to the left, where its channel lies, and is aligned on its
# pin edge and centred in the core height.
set left [$core xMin]
for {set column 0} {$column < $columns} {incr column} {
  set stack [lindex $stacks $column]
  set width [lindex $widths $column]
  set left [expr {$left + $channel}]
  set stack_height [expr {-$stack_gap}]
  foreach inst $stack {
    set stack_height [expr {$stack_height + $stack_gap + [[$inst getMaster] getHeight]}]
  }
  set y [expr {[$core yMin] + ($core_height - $stack_height) / 2}]
  foreach inst $stack {
    set master [$inst getMaster]
    lassign [pin_centre $master] pin_x pin_y pin_half
    set x [pin_x_place $left $pin_x $pin_half $grid_x $grid_x3 $clearance $step]
    set y [snap_up $y $pin_y $grid_y]
    if {$y + [$master getHeight] > [$core yMax] || $x + [$master getWidth] > [$core xMax]} {
      error "macro column $column does not fit the core"
    }
    $inst setOrient R0
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    set y [expr {$y + [$master getHeight] + $stack_gap}]
  }
  set left [expr {$left + $width}]
}
puts "macro columns: [llength $macros] macros in $columns columns, channels of\
  [ord::dbu_to_microns $channel] um"
