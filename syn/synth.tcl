# Synthesis to ASAP7 cells

yosys -import

set build $::env(NSP_BUILD)
set top $::env(NSP_TOP)
set out $::env(NSP_OUT)

# NSP_UNIT names one instance of nsp_top to synthesize alone, and NSP_SHELLS the instances that the
# top level keeps as empty shells
set unit ""
if {[info exists ::env(NSP_UNIT)]} {
  set unit $::env(NSP_UNIT)
}
set shells [list]
if {[info exists ::env(NSP_SHELLS)]} {
  set shells $::env(NSP_SHELLS)
}
set started [clock milliseconds]

# Run one pass and report its time
proc step {args} {
  global started
  set begin [clock milliseconds]
  yosys {*}$args
  set now [clock milliseconds]
  puts [format "synth: %-14s %7.1f s, %7.1f s in all" [lindex $args 0] \
    [expr {($now - $begin) / 1000.0}] [expr {($now - $started) / 1000.0}]]
  flush stdout
}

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
step read_slang {*}$defines --compat=vcs --ignore-assertions --keep-hierarchy --top $top -f rtl/nsp.f
step hierarchy -check -top $top

# Drop initial values, which a flop in silicon does not have
setattr -unset init

# Find the module of every unit instance in nsp_top
set unit_modules [dict create]
foreach module [split [string trim [tee -q -s result.string ls]] "\n"] {
  set module [string trim $module]
  if {$top eq "nsp_top" && [regexp {^\S+\$nsp_top\.(u_[a-z_]+)$} $module -> instance]} {
    dict set unit_modules $instance $module
  }
}

# Give a unit that is synthesized on its own, and the shells that the top level instantiates, the
# same plain name, so the netlists link into one block
proc unit_name {top instance} {
  return "${top}_$instance"
}

if {$unit ne ""} {
  # Take one unit of nsp_top with the parameters it has there
  set module [dict get $unit_modules $unit]
  set top [unit_name $top $unit]
  yosys rename $module $top
  step hierarchy -top $top
  puts "synth: unit $unit of nsp_top as $top"
} elseif {[llength $shells] > 0} {
  # Empty the shells and flatten the rest of the top level
  foreach instance $shells {
    set module [dict get $unit_modules $instance]
    yosys rename $module [unit_name $top $instance]
    yosys chtype -map $module [unit_name $top $instance]
    yosys blackbox [unit_name $top $instance]
  }
  puts "synth: top level with the shells [lsort $shells]"
} else {
  # Keep one module per unit of nsp_top and flatten everything below it. A lone unit is flattened
  # whole.
  dict for {instance module} $unit_modules {
    setattr -mod -set keep_hierarchy 1 $module
  }
  if {[dict size $unit_modules] > 0} {
    puts "synth: keeping units [lsort [dict keys $unit_modules]]"
  }
}

# Run the coarse steps of synth without its check passes, which take many minutes on the flattened
# units. make elab runs the same structural checks on every build.
puts "synth: coarse synthesis"
step proc
step flatten
step opt_expr
step opt_clean
step opt -nodffe -nosdff
step fsm
step opt
step wreduce
step peepopt
step opt_clean
step alumacc
step share
step opt
step memory -nomap
step opt_clean

# Map generic logic with parallel-prefix adders and without abc, which would rebuild them as ripple
# chains
puts "synth: fine synthesis"
step synth -top $top -run fine:check -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# Name every flop after the register it holds, before unused names are purged
yosys rename -wire t:*DFF*
opt -purge

# Map flops, then logic against the clock period
puts "synth: mapping to cells"
step dfflibmap -liberty $seq_lib {*}$dont_use_args
opt
setundef -zero
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
# Aim ABC at 70% of the period. It sees neither the flops' clock-to-output and setup times nor the
# port delays, and with the whole period as its target it rebuilds increments as ripple chains.
step abc {*}$lib_args {*}$dont_use_args -constr $out/abc.constr -D [expr {int(0.7 * $period)}]
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Check and report
check -assert -mapped
tee -q -o $out/area.rpt stat -top $top {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
puts "synth: netlist in $out/$top.v"
