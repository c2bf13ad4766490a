# Synthesis to ASAP7 cells

yosys -import

set build $::env(NSP_BUILD)
set top $::env(NSP_TOP)
set out $::env(NSP_OUT)

# Take the clock period from the constraints
set sdc [open syn/constraints.sdc r]
regexp {set period ([0-9]+)} [read $sdc] -> period
close $sdc
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

set defines [list -DSYNTHESIS]
if {$build eq "reduced"} {
  lappend defines -DNSP_REDUCED
}

# Slow-corner RVT cells and the memory macros behind the RAM wrappers
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macros [list fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 \
  fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46]

set lib_args [list]
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
foreach macro $macros {
  lappend lib_args -liberty $lib_dir/$macro.lib
}

# Keep the platform's dont-use list
set dont_use_args [list]
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}

# Read the cells and macros as black boxes
foreach {option lib} $lib_args {
  read_liberty -lib $lib
}

# Read the design with its hierarchy
puts "synth: reading $top of the $build build"
read_slang {*}$defines --compat=vcs --ignore-assertions --keep-hierarchy --top $top -f rtl/nsp.f
hierarchy -check -top $top

# Drop initial values, which a flop in silicon does not have
setattr -unset init

# Keep one module per unit of nsp_top and flatten everything below it. A lone unit is flattened whole.
set units [list]
foreach module [split [string trim [tee -q -s result.string ls]] "\n"] {
  set module [string trim $module]
  if {$top eq "nsp_top" && [regexp {^\S+\$nsp_top\.(u_[a-z_]+)$} $module -> instance]} {
    setattr -mod -set keep_hierarchy 1 $module
    lappend units $instance
  }
}
if {[llength $units] > 0} {
  puts "synth: keeping units [lsort $units]"
}

# Run the coarse steps of synth without its check passes, which take many minutes on the flattened
# units. make elab runs the same structural checks on every build.
puts "synth: coarse synthesis"
yosys proc
flatten
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
share
opt
memory -nomap
opt_clean

# Map generic logic with parallel-prefix adders and without abc, which would rebuild them as ripple
# chains
puts "synth: fine synthesis"
synth -top $top -run fine:check -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# Name every flop after the register it holds, before unused names are purged
yosys rename -wire t:*DFF*
opt -purge

# Map flops, then logic against the clock period
puts "synth: mapping to cells"
dfflibmap -liberty $seq_lib {*}$dont_use_args
opt
setundef -zero
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
# Aim ABC at 70% of the period. It sees neither the flops' clock-to-output and setup times nor the
# port delays, and with the whole period as its target it rebuilds increments as ripple chains.
abc {*}$lib_args {*}$dont_use_args -constr $out/abc.constr -D [expr {int(0.7 * $period)}]
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Check and report
check -assert -mapped
tee -q -o $out/area.rpt stat -top $top {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
puts "synth: netlist in $out/$top.v"
