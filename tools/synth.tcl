# Synthesis of one top at the slow corner, with timing reports by endpoint.
# Words: TOP OUT_DIR SDC SOURCE... (a source ending in .f is a file list).
# SYNTH_LIBS, SYNTH_DONT_USE and SYNTH_THREADS come from flow.mk, and
# SYNTH_STAGES may name a folder for the stages.
# SYNTH_PARAMETERS holds NAME=VALUE words for the parameters of the top.
# With SYNTH_SCOPE set to an instance name, the run is judged on the paths
# that start or end inside that instance, and the harness around it is only
# reported.

lassign $argv top out_dir sdc
set sources [lrange $argv 3 end]
set scope ""
if {[info exists env(SYNTH_SCOPE)]} {
  set scope $env(SYNTH_SCOPE)
}

set parameter_args {}
if {[info exists env(SYNTH_PARAMETERS)]} {
  foreach parameter $env(SYNTH_PARAMETERS) {
    lappend parameter_args -parameter $parameter
  }
}

proc in_scope {scope name} {
  return [expr {$scope eq "" || [string match "$scope.*" $name]}]
}

# FILE LISTS
# Paths in a list given by -F count from the list's folder, as the simulators
# and the linters read them.
proc expand_list {list_file files_var dirs_var} {
  upvar $files_var files
  upvar $dirs_var dirs
  set base [file dirname [file normalize $list_file]]
  set handle [open $list_file r]
  set text [read $handle]
  close $handle
  regsub -all -line {//.*$} $text {} text
  regsub -all -line {#.*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      expand_list [file join $base [lindex $words $i]] files dirs
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend dirs [file join $base $dir] }
      }
    } else {
      lappend files [file join $base $word]
    }
  }
}

set files {}
set dirs {}
foreach source $sources {
  if {[string match *.f $source]} {
    expand_list $source files dirs
  } else {
    lappend files [file normalize $source]
  }
}

# LIBRARIES AND RULES
file mkdir $out_dir
read_liberty {*}$env(SYNTH_LIBS)
set_dont_use $env(SYNTH_DONT_USE)
set_thread_count $env(SYNTH_THREADS)
set_design_rules -same_polarity

set include_args {}
foreach dir [lsort -unique $dirs] { lappend include_args -include $dir }
read_rtl -top $top {*}$include_args {*}$parameter_args {*}$files
read_sdc $sdc

# BUILD
# SYNTH_STAGES names a folder for the inner stages that guide eqcheck.
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 1 -digits 1 > $out_dir/worst_path.txt
report_checks -group_path_count 100000000 -format end -digits 1 > $out_dir/endpoints.txt

proc read_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

# STAGES
# An endpoint belongs to the register (or port) named without its indexes, so
# every bit of partial_q[k][h] counts towards the stage partial_q.
array set stage_slack {}
array set stage_count {}
array set seen {}
set timed_slack ""
set timed_path ""
set timed_end ""
set harness_slack ""
set harness_path ""
foreach line [split [read_text $out_dir/endpoints.txt] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+)(?:, from (\S+))?} $line -> end slack start]} {
    continue
  }
  regsub {/[A-Za-z0-9_]+$} $end {} register
  regsub {\$_.*$} $register {} register
  regsub -all {\[[^]]*\]} $register {} stage
  set path "from [regsub {\$_.*$} [regsub {/[A-Za-z0-9_]+$} $start {}] {}] to $register"
  if {[info exists seen($end)]} {
    continue
  }
  set seen($end) 1
  if {![info exists stage_slack($stage)] || $slack < $stage_slack($stage)} {
    set stage_slack($stage) $slack
  }
  incr stage_count($stage)
  if {[in_scope $scope $end] || [in_scope $scope $start]} {
    if {$timed_slack eq "" || $slack < $timed_slack} {
      set timed_slack $slack
      set timed_path $path
      set timed_end $end
    }
  } elseif {$harness_slack eq "" || $slack < $harness_slack} {
    set harness_slack $slack
    set harness_path $path
  }
}

# The worst judged path in full, when the harness holds a worse one
if {$scope ne "" && $timed_end ne ""} {
  report_checks -to [list $timed_end] -path_count 1 -digits 1 > $out_dir/worst_path.txt
}

# LAYOUT ESTIMATE
# The estimate adds wires by area, the clock tree and port buffers, so its
# worst slack can lie on either side of the endpoint timing.
set estimate_slack ""
set estimate_path ""
foreach line [split [read_text $out_dir/estimate.txt] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .*slack (\S+)} $line -> start end slack]} {
    if {![in_scope $scope $start] && ![in_scope $scope $end]} {
      continue
    }
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
      set estimate_path "from [regsub {\$_.*$} $start {}] to [regsub {\$_.*$} $end {}]"
    }
  }
}

# SUMMARY
set results [read_text $out_dir/results.txt]
regexp -line {^cells (\S+)} $results -> cells
regexp -line {^registers (\S+)} $results -> registers
regexp -line {^area (\S+)} $results -> area
foreach {name value} [list cells $cells registers $registers area $area \
                          timed_slack $timed_slack estimate_slack $estimate_slack] {
  if {$value eq ""} {
    puts stderr "synthesis of $top: no $name in the reports"
    exit 1
  }
}

set summary [open $out_dir/summary.txt w]
puts $summary "top             $top"
puts $summary "cells           $cells"
puts $summary "registers       $registers"
puts $summary "area            $area um2"
puts $summary "worst slack     $timed_slack ps (endpoint timing, $timed_path)"
puts $summary "estimate slack  [format %.1f $estimate_slack] ps (layout estimate, $estimate_path)"
if {$scope ne ""} {
  puts $summary "judged on       paths that start or end in $scope"
  if {$harness_slack ne ""} {
    puts $summary "harness slack   $harness_slack ps (endpoint timing, $harness_path, not judged)"
  }
}
puts $summary ""
puts $summary [format "%-60s %10s %9s" stage "slack/ps" endpoints]
foreach stage [lsort [array names stage_slack]] {
  puts $summary [format "%-60s %10s %9d" $stage $stage_slack($stage) $stage_count($stage)]
}
close $summary

set failed 0
if {$timed_slack < 0} {
  puts stderr "synthesis of $top: negative slack $timed_slack ps $timed_path"
  set failed 1
}
if {$estimate_slack < 0} {
  puts stderr "synthesis of $top: negative slack $estimate_slack ps by the layout estimate $estimate_path"
  set failed 1
}
if {$failed} {
  exit 1
}
