# Slack of each corner, failing paths and unrouted nets of the finished layout, for the pass
# check. Runs at the end of the final report, with the extracted parasitics loaded.

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# worst slack per corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws %.3f setup_tns %.3f hold_ws %.3f hold_tns %.3f" \
    $corner [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# Nets with pins on two or more cells or ports need wires.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts $report "nets signal $signal_nets unrouted $unrouted"

# design size
set stdcell_area 0.0
set stdcells 0
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macro_count
  } elseif {![$master isFiller] && [$master getType] ne "CORE_SPACER"} {
    incr stdcells
  }
}
puts $report "cells $stdcells macros $macro_count"
close $report

# failing paths of each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 20 -slack_max 0 \
    -fields {slew capacitance fanout} -digits 3 > $::env(REPORTS_DIR)/6_failing_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -slack_max 0 \
    -fields {slew capacitance fanout} -digits 3 > $::env(REPORTS_DIR)/6_failing_hold_$corner.rpt
  report_checks -path_delay max -corner $corner -sort_by_slack -digits 3 > $::env(REPORTS_DIR)/6_worst_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -sort_by_slack -digits 3 > $::env(REPORTS_DIR)/6_worst_hold_$corner.rpt
}
