# Slack per corner and routing check

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report w]

# Measure each corner's clock insertion delay, the earliest clock arrival at a register, and take it
# as the minimum input delay there. The launching flops of a neighbour, and the reset synchronizer
# that drives rst_ni, sit on the same tree.
proc insertion_delay {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $corner
  set text [sta::redirect_string_end]
  if {![regexp {\n\s*(-?[0-9.]+)\s+-?[0-9.]+ latency} $text -> delay]} {
    error "signoff: no clock latency at corner $corner"
  }
  return $delay
}

# Return the worst slack of one check, or a dash when no path has it
proc check_slack {corner path_delay group} {
  set path [lindex [find_timing_paths -path_delay $path_delay -path_group $group -scenes $corner] 0]
  if {$path eq ""} {
    return "-"
  }
  return [format %.1f [get_property $path slack]]
}

# Write the worst setup, hold, recovery and removal slack of every corner. Recovery and removal
# time the release of rst_ni at the asynchronous reset pins.
set sta_recovery_removal_checks_enabled 1
set inputs [all_inputs -no_clocks]
foreach corner $::env(CORNERS) {
  set insertion [insertion_delay $corner]
  set_input_delay -min $insertion -clock clk $inputs
  set setup [check_slack $corner max clk]
  set hold [check_slack $corner min clk]
  set recovery [check_slack $corner max asynchronous]
  set removal [check_slack $corner min asynchronous]
  puts $out [format \
    "corner %s insertion_ps %.1f setup_ps %s hold_ps %s recovery_ps %s removal_ps %s" \
    $corner $insertion $setup $hold $recovery $removal]
  puts "signoff: corner $corner insertion [format %.1f $insertion] ps, setup $setup ps,\
    hold $hold ps, recovery $recovery ps, removal $removal ps"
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
