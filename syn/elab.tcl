# Structural elaboration checks

yosys -import

set build full
if {[info exists ::env(NSP_BUILD)]} {
  set build $::env(NSP_BUILD)
}
set top nsp_top
if {[info exists ::env(NSP_TOP)]} {
  set top $::env(NSP_TOP)
}
set defines [list -DSYNTHESIS]
if {$build eq "reduced"} {
  lappend defines -DNSP_REDUCED
}

# Read the whole design with the behavioral macro models
yosys read_slang {*}$defines --top $top -f rtl/nsp.f -f rtl/common_sim.f
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Fail on latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys tee -q -o build/elab_${top}_$build.stat stat
