# Timing at the slow corner

set top $::env(NSP_TOP)
set out $::env(NSP_OUT)
set own $top
if {[info exists ::env(NSP_UNIT)]} {
  set own $::env(NSP_UNIT)
  set top ${top}_$own
}
source syn/libraries.tcl

# Link the netlist, or the top level with the buffered netlists of its units, and apply the
# constraints. The top level's own logic is timed as Yosys maps it, because OpenROAD cannot buffer
# it without loading the units whole.
set netlists [list $out/${top}_buffered.v]
if {[info exists ::env(NSP_UNIT_NETLISTS)]} {
  set netlists [concat $::env(NSP_UNIT_NETLISTS) [list $out/$top.v]]
}
foreach netlist $netlists {
  puts "timing: reading $netlist"
  read_verilog $netlist
}
link_design $top
read_sdc syn/constraints.sdc

# Time data pins only. The reset tree is built in layout, so recovery and removal checks mean
# nothing yet.
set sta_recovery_removal_checks_enabled 0

# Report the whole block
puts "timing: worst paths of $top"
report_checks -path_delay max -group_path_count 50 -endpoint_path_count 1 -fields {fanout cap slew} \
  -digits 1 > $out/timing_worst.rpt
report_tns -digits 1 > $out/timing_summary.rpt
report_wns -digits 1 >> $out/timing_summary.rpt

# Sort the flops and macros by unit, the top level's own under its name
set endpoints [dict create]
foreach cell [get_cells -hierarchical *] {
  if {![regexp {^(DFF|ASYNC_DFF|fakeram|fakeregfile)} [get_property $cell ref_name]]} {
    continue
  }
  set unit $own
  regexp {^(u_[a-z_]+)/} [get_full_name $cell] -> unit
  dict lappend endpoints $unit $cell
}

# Take each unit's cell area from the synthesis reports beside the netlists
set areas [dict create]
foreach netlist $netlists {
  set area_file [open [file dirname $netlist]/area.rpt r]
  foreach line [split [read $area_file] "\n"] {
    if {[regexp {Chip area for module '\\?(\S+)': ([0-9.]+)} $line -> module area]} {
      set unit $module
      regexp {\$nsp_top\.(u_[a-z_]+)$} $module -> unit
      regexp {^nsp_top_(u_[a-z_]+)$} $module -> unit
      dict set areas $unit [format "%.0f" $area]
    }
  }
  close $area_file
}

# Report the worst paths into each unit and count its failing endpoints
set summary [open $out/summary.txt w]
puts $summary [format "%-16s %12s %10s %10s" unit area_um2 slack_ps failing]
foreach unit [lsort [dict keys $endpoints]] {
  puts "timing: worst paths into $unit"
  set cells [dict get $endpoints $unit]
  report_checks -path_delay max -to $cells -group_path_count 10 -endpoint_path_count 1 \
    -digits 1 > $out/timing_$unit.rpt
  set slack [get_property [lindex [find_timing_paths -path_delay max -to $cells] 0] slack]
  set failing [llength [find_timing_paths -path_delay max -to $cells -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0]]
  set area "-"
  if {[dict exists $areas $unit]} {
    set area [dict get $areas $unit]
  }
  puts $summary [format "%-16s %12s %10.1f %10d" $unit $area $slack $failing]
}

# Report the output ports
puts "timing: worst paths to the outputs"
report_checks -path_delay max -to [all_outputs] -group_path_count 10 -endpoint_path_count 1 \
  -digits 1 > $out/timing_outputs.rpt
set slack [get_property [lindex [find_timing_paths -path_delay max -to [all_outputs]] 0] slack]
set failing [llength [find_timing_paths -path_delay max -to [all_outputs] -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0]]
puts $summary [format "%-16s %12s %10.1f %10d" outputs - $slack $failing]
close $summary
