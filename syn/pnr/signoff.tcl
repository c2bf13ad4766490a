# Slack per corner and routing check

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report w]

# Write the worst setup and hold slack of every corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $out [format "corner %s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
  puts "signoff: corner $corner setup [format %.1f $setup] ps, hold [format %.1f $hold] ps"
}

# Count signal nets with more than one pin and no routed wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $signal_nets unrouted $unrouted"
puts "signoff: $unrouted of $signal_nets signal nets unrouted"
close $out
puts "signoff: report in $report"
