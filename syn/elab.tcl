# Structural elaboration checks

yosys -import

set build full
if {[info exists ::env(NSP_BUILD)]} {
  set build $::env(NSP_BUILD)
}
set defines [list -DSYNTHESIS]
if {$build eq "reduced"} {
  lappend defines -DNSP_REDUCED
}

# Read the design with the macro models, then keep the macros as black boxes
read_slang {*}$defines --top nsp_top -f rtl/nsp.f -f rtl/common_sim.f
hierarchy -check -top nsp_top
blackbox fakeram*
proc
flatten
opt_clean

# Fail on latches, loops, undriven and multiply driven nets
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
tee -o build/elab_$build.stat stat
