# Synthesis of one top at the slow corner. Words: name/value pairs for top, files (a file list),
# sdc, out (a folder), libs (standard cells first), lefs (technology first), reset (a port, or
# empty), hierarchy (empty, or "units" to group the cells by module for a report per unit) and
# stages (a folder for the equivalence checker's hints, or empty).
array set arg $argv
foreach name {top files sdc out libs lefs} {
  if {![info exists arg($name)]} {
    error "synth.tcl: missing word '$name'"
  }
}

# file list with nested -f lists, +incdir+ folders and // comments, paths from the working
# folder; the include folders are collected in include_dirs
set include_dirs {}
proc read_file_list {path} {
  global include_dirs
  set sources {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[read_file_list $nested]
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
      foreach folder [split $folders "+"] {
        if {$folder ne ""} {
          lappend include_dirs [string trimright $folder "/"]
        }
      }
    } else {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

file mkdir $arg(out)
set_thread_count 2

foreach lib $arg(libs) {
  read_liberty $lib
}
read_lef -tech [lindex $arg(lefs) 0]
foreach lef [lrange $arg(lefs) 1 end] {
  read_lef -library $lef
}

set sources [read_file_list $arg(files)]
set include_options {}
foreach folder $include_dirs {
  lappend include_options -include $folder
}
# Grouping keeps the optimisation across module borders, so the totals stay close to a flat run.
if {[info exists arg(hierarchy)] && $arg(hierarchy) eq "units"} {
  set_keep_hierarchy -all -across
}
read_rtl -top $arg(top) {*}$include_options {*}$sources
if {[info exists arg(reset)] && $arg(reset) ne ""} {
  set_reset_inputs $arg(reset)
}
set_design_rules -same_polarity
read_sdc $arg(sdc)
# Synthesis-only margin: the netlist is built for 80 % of the clock period, and every report
# below times it against the full period of the SDC. See README.rst for the reason.
set_layout_estimate -figures {aim 0.8}
if {[info exists arg(stages)] && $arg(stages) ne ""} {
  synthesize -stages $arg(stages)
} else {
  synthesize
}

write_netlist $arg(out)/$arg(top).v
report_results > $arg(out)/results.rpt
report_checks -path_count 20 > $arg(out)/timing.rpt
report_checks -path_count 2000 -format end > $arg(out)/endpoints.rpt
report_estimate -path_count 4 > $arg(out)/estimate.rpt
report_cell_usage > $arg(out)/area.rpt
report_design_area >> $arg(out)/area.rpt
report_memories > $arg(out)/memories.rpt

# summary
set area 0.0
set cells [get_cells *]
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
set summary [open $arg(out)/summary.txt w]
puts $summary [format "top         %s" $arg(top)]
puts $summary [format "worst slack %.3f ns" [worst_slack -max]]
puts $summary [format "tns         %.3f ns" [total_negative_slack -max]]
puts $summary [format "cells       %d" [llength $cells]]
puts $summary [format "area        %.1f um2" $area]
close $summary
