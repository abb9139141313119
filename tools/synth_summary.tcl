# The summary is parsed from the reports of one run, after synthesis or alone
# on a finished run. A report that does not parse stops the run, so a summary
# is never written from partial figures.
set top     $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT_DIR)

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# First match of a line pattern in a report, or an error that names the report
proc report_value {text pattern report name} {
  if {![regexp -line $pattern $text -> value]} {
    error "$report report has no $name"
  }
  return $value
}

proc results_value {text name} {
  return [report_value $text "^$name (\\S+)" results $name]
}

# Cells, registers, macros and kept instances of each module of the cell report
proc module_counts {text} {
  set counts [dict create]
  set module ""
  foreach line [split $text "\n"] {
    if {[regexp {^=== (.+) ===$} $line -> section]} {
      set module [expr {[string match "* *" $section] ? "" : $section}]
      if {$module ne ""} {
        dict set counts $module [dict create cells 0 registers 0 macros 0 instances {}]
      }
    } elseif {$module eq ""} {
      continue
    } elseif {[regexp {^\s+(\d+)\s+[\d.]+\s+cells$} $line -> number]} {
      dict set counts $module cells $number
    } elseif {[regexp {^\s+(\d+)\s+[\d.]+\s+(\S+)$} $line -> number cell]} {
      if {[string match "DFF*" $cell]} {
        dict set counts $module registers [expr {[dict get $counts $module registers] + $number}]
      } elseif {[string match "fake*" $cell]} {
        dict set counts $module macros [expr {[dict get $counts $module macros] + $number}]
      }
    } elseif {[regexp {^\s+(\d+)\s+-\s+(\S+)$} $line -> number instance]
              && $instance ni {submodules ports}} {
      set instances [dict get $counts $module instances]
      dict set counts $module instances [lappend instances $instance]
    }
  }
  if {[dict size $counts] == 0} {
    error "cell report has no module section"
  }
  return $counts
}

# Register names lose the cell tag and pin that synthesis gives them
proc source_name {name} {
  regsub {\$_[A-Z0-9_]+_(/[A-Z]+)?$} $name "" name
  return $name
}

# Slack, start, end and logic depth of each path of the path report
proc path_list {text} {
  set paths {}
  set path {}
  foreach line [split $text "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      if {$path ne ""} {
        lappend paths $path
      }
      set path [dict create end [source_name $end] slack $slack start "" depth 0]
    } elseif {$path ne "" && [regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
      dict set path start [source_name $start]
    } elseif {$path ne "" && [string match "* -> *" $line] && ![string match "*/CLK -> *" $line]} {
      dict incr path depth
    }
  }
  if {$path ne ""} {
    lappend paths $path
  }
  foreach path $paths {
    if {[dict get $path start] eq ""} {
      error "path report has a path without a start point"
    }
  }
  return $paths
}

# Worst endpoint under each kept instance, whose cells carry its name and a
# slash ahead of the cell's own name and pin
proc instance_worst {text} {
  set worst [dict create]
  foreach line [split $text "\n"] {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
      continue
    }
    regsub {/[^/]+$} $end "" cell
    set slash [string first / $cell]
    set instance [expr {$slash < 0 ? "(top)" : [string range $cell 0 [expr {$slash - 1}]]}]
    if {![dict exists $worst $instance]} {
      dict set worst $instance [list $slack [source_name $start] [source_name $end]]
    }
  }
  return $worst
}

# FIGURES
set results  [read_text $out_dir/results.rpt]
set counts   [module_counts [read_text $out_dir/cells.rpt]]
set paths    [path_list [read_text $out_dir/paths.rpt]]
set worst    [instance_worst [read_text $out_dir/endpoints.rpt]]
set estimate [read_text $out_dir/estimate.rpt]
if {[llength $paths] == 0} {
  error "path report has no timed path"
}
set estimate_slack [report_value $estimate {^Path from .* slack (\S+)$} "layout estimate" path]
set period [report_value $estimate {^Module \S+: period ([\d.]+)} "layout estimate" period]
set wire_figures {}
foreach figure {wire_capacitance wire_resistance wire_per_sink wire_per_um} {
  lappend wire_figures [report_value $estimate "^Figures .* $figure (\\S+)" "layout estimate" $figure]
}
set clock_tree [report_value $estimate {^Figures .*\(a tree of ([\d.]+) ps} "layout estimate" "clock tree"]

# SUMMARY

set summary [open $out_dir/summary.rpt w]
puts $summary "design $top, [results_value $results cells] cells,\
  [results_value $results registers] registers, worst slack\
  [format %.1f [results_value $results {worst slack}]] ps at [format %.0f $period] ps\
  ([format %.1f $estimate_slack] ps by the layout estimate)"
lassign $wire_figures wire_capacitance wire_resistance wire_per_sink wire_per_um
puts $summary "layout estimate: wire $wire_capacitance fF and $wire_resistance kohm per um,\
  load $wire_per_sink fF per sink and $wire_per_um fF per um, clock tree $clock_tree ps"
puts $summary ""
puts $summary [format "%-28s %8s %10s %7s  %s" module cells registers macros instances]
dict for {module figures} $counts {
  puts $summary [format "%-28s %8d %10d %7d  %s" $module \
    [dict get $figures cells] [dict get $figures registers] [dict get $figures macros] \
    [dict get $figures instances]]
}
if {[dict size $worst] > 1} {
  puts $summary ""
  puts $summary [format "%-20s %9s  %s" instance slack "worst path"]
  foreach instance [lsort -dictionary [dict keys $worst]] {
    lassign [dict get $worst $instance] slack start end
    puts $summary [format "%-20s %9.1f  %s -> %s" $instance $slack $start $end]
  }
}

puts $summary ""
puts $summary [format "%9s %6s  %s" slack depth path]
foreach path $paths {
  puts $summary [format "%9.1f %6d  %s -> %s" [dict get $path slack] [dict get $path depth] \
    [dict get $path start] [dict get $path end]]
}
close $summary

set slack_file [open $out_dir/worst_slack w]
puts $slack_file [results_value $results {worst slack}]
close $slack_file
