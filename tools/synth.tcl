# Synthesis and timing of one top with gatesyn.
# Usage: gatesyn tools/synth.tcl OUT_DIR TOP FILELIST SDC [NAME=VALUE|box=MODULE|keep=MODULE ...]
# The Liberty files come from SYNTH_LIBS (macros last) and the cells to avoid
# from SYNTH_DONT_USE. The slacks are judged by synth-summary in synth.mk.

lassign $argv out_dir top filelist sdc
set extra [lrange $argv 4 end]
file mkdir $out_dir

# file lists: plain files, -F lists relative to their own folder, -G parameters
proc read_list {path} {
  set folder [file dirname $path]
  set channel [open $path]
  set words [regexp -all -inline {\S+} [regsub -all -line {//.*$|#.*$} [read $channel] ""]]
  close $channel
  set files {}
  set params {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F" || $word eq "-f"} {
      incr index
      lassign [read_list [file join $folder [lindex $words $index]]] more_files more_params
      lappend files {*}$more_files
      lappend params {*}$more_params
    } elseif {[string match -G* $word]} {
      lappend params [string range $word 2 end]
    } else {
      lappend files [file normalize [file join $folder $word]]
    }
  }
  return [list $files $params]
}

lassign [read_list $filelist] files params
set boxes {}
set keeps {}
foreach word $extra {
  if {[string match box=* $word]} {
    lappend boxes [string range $word 4 end]
  } elseif {[string match keep=* $word]} {
    lappend keeps [string range $word 5 end]
  } else {
    lappend params $word
  }
}

# libraries
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach pattern $env(SYNTH_DONT_USE) {
  set_dont_use $pattern
}

# design
set options [list -top $top]
foreach param $params {
  lappend options -parameter $param
}
foreach box $boxes {
  lappend options -blackbox $box
}
set_design_rules -same_polarity
set_thread_count $env(SYNTH_THREADS)
if {[llength $keeps] > 0} {
  set_keep_hierarchy -ports {*}$keeps
}
read_rtl {*}$options {*}$files
link_design
read_sdc $sdc
synthesize

# reports
write_netlist $out_dir/$top.v
report_worst_slack -max > $out_dir/timing.rpt
report_tns -max >> $out_dir/timing.rpt
report_checks -path_count 200 -format end >> $out_dir/timing.rpt
report_checks -path_count 10 >> $out_dir/timing.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
if {[llength $keeps] > 0 && [catch {report_borders > $out_dir/borders.rpt} message]} {
  puts "report_borders: $message"
}
report_results > $out_dir/cells.rpt
report_cell_usage >> $out_dir/cells.rpt
report_results
