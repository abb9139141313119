# SETTINGS
# They come from the environment, where synth_design of tools.mk puts them.
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synthesis setting $name is not given"
  }
  return $default
}

set top        [setting SYNTH_TOP]
set file_list  [setting SYNTH_FILE_LIST]
set sdc        [setting SYNTH_SDC]
set out_dir    [setting SYNTH_OUT_DIR]
set cell_libs  [setting SYNTH_CELL_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS]
set lefs       [setting SYNTH_LEFS]
set wire_rc    [setting SYNTH_WIRE_RC none]
set dont_use   [setting SYNTH_DONT_USE]
set keep       [setting SYNTH_KEEP none]
set keep_ports [setting SYNTH_KEEP_PORTS none]
set threads    [setting SYNTH_THREADS 1]
set effort     [setting SYNTH_EFFORT medium]
set path_count [setting SYNTH_PATHS 3]
set reset      [setting SYNTH_RESET i_rst_n]
set stages     [setting SYNTH_STAGES none]
set parameters [setting SYNTH_PARAMETERS none]
set provable   [setting SYNTH_PROVABLE 0]
set derate     [setting SYNTH_DERATE 0]

file mkdir $out_dir
set_thread_count $threads

# LIBRARIES
# The cells come first because the first library sets the time unit (ps).
read_liberty -dont_use $dont_use $cell_libs
read_liberty $macro_libs

# LAYOUT ESTIMATE
# Without LEF the estimate falls back to a default wire and guesses resistance
# from the cell sizes. The layout's own RC script sets the wire per um.
read_lef $lefs
if {$wire_rc ne "none"} {
  source $wire_rc
}

# The estimate's wires are shorter than those of the timing report, which
# grow with the area of the whole netlist, and synthesis spends all time to
# spare on area. Paths between registers are therefore built for a derated
# clock, while the report still times them at the clock of the SDC.
if {$derate > 0} {
  set_layout_estimate -figures [list derate $derate]
}

# DESIGN
set macros {}
foreach lib $macro_libs {
  lappend macros [file rootname [file tail $lib]]
}
set blackbox_options {}
foreach macro $macros {
  lappend blackbox_options -blackbox $macro
}

# A file list holds sources, +define+ and +incdir+ lines, and comments.
proc read_file_list {list_file} {
  set options {}
  set sources {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^\+define\+(.+)$} $line -> defines]} {
      foreach define [split $defines +] {
        if {$define ne ""} {
          lappend options -define $define
        }
      }
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
      foreach folder [split $folders +] {
        if {$folder ne ""} {
          lappend options -include $folder
        }
      }
    } elseif {[string match "-*" $line] || [string match "+*" $line]} {
      error "$list_file: option $line is not understood"
    } else {
      lappend sources $line
    }
  }
  close $channel
  return [list $options $sources]
}

set parameter_options {}
if {$parameters ne "none"} {
  foreach parameter $parameters {
    lappend parameter_options -parameter $parameter
  }
}

lassign [read_file_list $file_list] list_options sources
read_rtl -top $top {*}$list_options {*}$parameter_options {*}$blackbox_options {*}$sources

set_design_rules -same_polarity
set_reset_inputs $reset
if {$keep ne "none"} {
  set_keep_hierarchy $keep
}
if {$keep_ports ne "none"} {
  set_keep_hierarchy -ports {*}$keep_ports
}

link_design $top
read_sdc $sdc

# BUILD
# The inner stages only guide the equivalence check and leave the netlist as it is.
set stage_options {}
if {$stages ne "none"} {
  lappend stage_options -stages $stages
}
if {$provable} {
  lappend stage_options -provable
}
synthesize -effort $effort {*}$stage_options
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count $path_count -digits 1 > $out_dir/paths.rpt
report_checks -path_count 10000000 -format end -digits 1 > $out_dir/endpoints.rpt
report_worst_slack -max -digits 1 > $out_dir/slack.rpt
report_estimate -path_count $path_count > $out_dir/estimate.rpt
report_memories > $out_dir/memories.rpt

# SUMMARY
source [file join [file dirname [info script]] synth_summary.tcl]
