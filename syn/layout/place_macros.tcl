set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Tracks of the platform in database units. M4 and M5 have a pitch of 48
# from an offset of 12, M3 a pitch of 36 from an offset of 9, and both
# patterns repeat every 144.
set track_pitch 48
set grid_pitch 144
set pin_center_phase 132

# Rounds a position in microns to the nearest one at phase in database units.
proc snap {position phase dbu pitch} {
  set units [expr {round($position * $dbu)}]
  set units [expr {$units + (($phase - $units) % $pitch + $pitch / 2) % $pitch - $pitch / 2}]
  return [expr {$units / double($dbu)}]
}

# Space between a column's end and the core edge
set edge_margin 10.0

# MACROS BY NAME
# Sorting by name keeps the tiles of one RAM next to each other.
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# COLUMNS
set column_limit [expr {$core_uy - $core_ly - 2 * $edge_margin}]
set columns {}
set column {}
set column_height 0.0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$height > $column_limit} {
    utl::error FLW 901 "Macro [lindex $entry 0] is taller than the core allows."
  }
  set added [expr {[llength $column] ? $column_height + $halo_y + $height : $height}]
  if {[llength $column] && $added > $column_limit} {
    lappend columns [list $column $column_height]
    set column {}
    set added $height
  }
  lappend column [lindex $entry 1]
  set column_height $added
}
if {[llength $column]} {
  lappend columns [list $column $column_height]
}

proc signal_pin_width {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      set box [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
      return [expr {[$box xMax] - [$box xMin]}]
    }
  }
  utl::error FLW 903 "Macro [$master getName] has no signal pin."
}

proc column_width {column dbu} {
  set width 0.0
  foreach inst $column {
    set width [expr {max($width, [[$inst getMaster] getWidth] / double($dbu))}]
  }
  return $width
}

# PLACEMENT
# Every macro of the platform has its signal pins on M4 along its left side,
# on every second track. All macros are placed R0, so no two pin sides face
# each other, and each column sits at the right end of an equal share of the
# core width. Every pin side thus faces a channel of cells the width of that
# share less the column, and the last column's back keeps the margin to the
# core edge.
set slot_width [expr {($core_ux - $edge_margin - $core_lx) / [llength $columns]}]
set slot_ux [expr {$core_lx + $slot_width}]
foreach entry $columns {
  lassign $entry column height
  set width [column_width $column $dbu]
  set x [expr {$slot_ux - $width}]
  if {$x - $core_lx < $edge_margin} {
    utl::error FLW 902 "The macro columns do not fit the core with room for their pins."
  }

  set y [expr {$core_ly + ($core_uy - $core_ly - $height) / 2}]
  foreach inst $column {
    set master [$inst getMaster]
    # The pins sit on M4 tracks, and no M3 or M5 track crosses a pin. Columns
    # whose pins were crossed by an M3 or an M5 track left hundreds of M4
    # spacing faults at their pins, where the router reached them through
    # vias on the pins.
    set pin_center [expr {[signal_pin_width $master] / 2}]
    set origin_x [snap $x [expr {$pin_center_phase - $pin_center}] $dbu $grid_pitch]
    set origin_y [snap $y 0 $dbu $track_pitch]
    place_macro -macro_name [$inst getName] -location [list $origin_x $origin_y] \
      -orientation R0 -exact
    $inst setPlacementStatus FIRM
    set y [expr {$y + [$master getHeight] / double($dbu) + $halo_y}]
  }
  set slot_ux [expr {$slot_ux + $slot_width}]
}
