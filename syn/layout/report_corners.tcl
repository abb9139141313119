set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# SLACK AT EACH CORNER
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# CELLS AND DIE
# Fillers and taps are left out of the cell count.
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
puts $report "cells $cells macros $macros"
puts $report [format "die %.0f" $die_area]

# ROUTED NETS
# A signal net with two or more pins and no wire counts as unrouted.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"

# CLOCKS
foreach clock [all_clocks] {
  puts $report [format "clock %s period %.1f" [get_name $clock] [get_property $clock period]]
}

# PORT DELAYS
# A check writes nothing where it finds nothing, and otherwise a heading
# and one port or pin a line. Both the names and all lines are counted, so
# that output of another form fails the layout too.
set checks {
  no_input_delay ports
  no_output_delay ports
  unconstrained_endpoints pins
}
foreach {check kind} $checks {
  set file $::env(REPORTS_DIR)/6_check_$check.rpt
  check_setup -verbose -$check > $file
  set channel [open $file r]
  set text [read $channel]
  close $channel
  set names 0
  set lines 0
  foreach line [split $text "\n"] {
    set name [string trim $line]
    if {$name eq ""} {
      continue
    }
    incr lines
    if {[llength [get_ports -quiet $name]] || [llength [get_pins -quiet $name]]} {
      incr names
    }
  }
  puts $report "check $check $kind $names lines $lines"
}
close $report

# The constraints as the layout holds them, and its ports, from which every
# port's min and max delays are read again.
write_sdc -no_timestamp $::env(REPORTS_DIR)/6_constraints.sdc
set ports [open $::env(REPORTS_DIR)/6_ports.rpt w]
foreach port [all_inputs -no_clocks] {
  puts $ports "input [get_name $port]"
}
foreach port [all_outputs] {
  puts $ports "output [get_name $port]"
}
close $ports
