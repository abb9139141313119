set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# M4 and M5 tracks of the platform, in database units
set track_offset 12
set track_pitch 48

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

# PAIRS
# Every macro of the platform has its signal pins on M4 along its left side,
# on every second track. Columns are paired back to back with their pins
# facing out, so that each pin side faces a wide channel of cells and never
# another macro or the core edge. The left column of a pair is placed R0, the
# right one MY, and a column left over faces left.
set groups {}
for {set index 0} {$index < [llength $columns]} {incr index 2} {
  lappend groups [lrange $columns $index [expr {$index + 1}]]
}

set slot_width [expr {($core_ux - $core_lx) / [llength $groups]}]
set slot_lx $core_lx
foreach group $groups {
  set widths {}
  foreach entry $group {
    lappend widths [column_width [lindex $entry 0] $dbu]
  }
  set group_width [expr {[tcl::mathop::+ {*}$widths] + ([llength $group] - 1) * $halo_x}]
  set x [expr {$slot_lx + ($slot_width - $group_width) / 2}]
  if {$x - $core_lx < $edge_margin || $core_ux - ($x + $group_width) < $edge_margin} {
    utl::error FLW 902 "The macro columns do not fit the core with room for their pins."
  }

  set side 0
  foreach entry $group width $widths {
    lassign $entry column height
    set orientation [expr {$side == 0 ? "R0" : "MY"}]
    set y [expr {$core_ly + ($core_uy - $core_ly - $height) / 2}]
    foreach inst $column {
      set master [$inst getMaster]
      set pin_width [signal_pin_width $master]
      set macro_width [expr {[$master getWidth] / double($dbu)}]
      # A narrower macro sits against the back of its column.
      set macro_x [expr {$side == 0 ? $x + $width - $macro_width : $x}]
      # The pins sit on M4 tracks, and each pin lies midway between two M5
      # tracks. A pin crossed by an M5 track drew the router into vias that
      # broke spacing to the macro's own M4 obstruction.
      set pin_center [expr {$side == 0 ? $pin_width / 2 : [$master getWidth] - $pin_width / 2}]
      set origin_x [snap $macro_x [expr {$track_offset + $track_pitch / 2 - $pin_center}] \
        $dbu $track_pitch]
      set origin_y [snap $y 0 $dbu $track_pitch]
      place_macro -macro_name [$inst getName] -location [list $origin_x $origin_y] \
        -orientation $orientation -exact
      $inst setPlacementStatus FIRM
      set y [expr {$y + [$master getHeight] / double($dbu) + $halo_y}]
    }
    set x [expr {$x + $width + $halo_x}]
    incr side
  }
  set slot_lx [expr {$slot_lx + $slot_width}]
}
