# Fanout buffering and sizing before timing

set top $::env(NSP_TOP)
set out $::env(NSP_OUT)
if {[info exists ::env(NSP_UNIT)]} {
  set top ${top}_$::env(NSP_UNIT)
}
set platform $::env(FLOW_HOME)/platforms/asap7
set macros [list fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 \
  fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46]

# Read the technology, the cells and the macros
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
source syn/libraries.tcl

# Link the netlist and apply the constraints
puts "buffer: linking $out/$top.v"
read_verilog $out/$top.v
link_design $top
read_sdc syn/constraints.sdc

# Repair data paths only. The reset tree is built in layout, so recovery and removal mean nothing
# yet.
set sta_recovery_removal_checks_enabled 0
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
source $platform/setRC.tcl

# Buffer by fanout and gain, as the flow does before placement. Synthesis leaves nets that drive
# dozens of macro pins from one gate, which would otherwise dominate every report.
puts "buffer: repairing fanout"
repair_design -pre_placement -buffer_gain 4

# Size up and swap cells on failing paths, as the flow does at floorplan
puts "buffer: repairing setup"
repair_timing -setup -skip_last_gasp -sequence "unbuffer,sizeup,swap"
write_verilog $out/${top}_buffered.v
puts "buffer: netlist in $out/${top}_buffered.v"
