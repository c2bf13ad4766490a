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
set started [clock milliseconds]

# Run one pass and report its time
proc step {args} {
  global build started
  set begin [clock milliseconds]
  yosys {*}$args
  set now [clock milliseconds]
  puts [format "elab: %-7s %-12s %6.1f s, %6.1f s in all" $build [lindex $args 0] \
    [expr {($now - $begin) / 1000.0}] [expr {($now - $started) / 1000.0}]]
  flush stdout
}

# Read the whole design with the behavioral macro models
step read_slang {*}$defines --top $top -f rtl/nsp.f -f rtl/common_sim.f
step hierarchy -check -top $top

# Check that read_slang left no process. It lowers every process itself, and a proc pass would
# only rescan the whole netlist for about a minute.
step select -assert-none p:*
step flatten

# Cut wide cells into slices of 64 bits before the checks. The check pass costs the square of a
# cell's width, and the array writes of the near and far engines make cells of up to 16,384 bits.
# No opt_clean runs first, so unused logic is checked as well.
step demuxmap
step techmap -max_iter 1 -map syn/elab_slices.v r:WIDTH>64 r:Y_WIDTH>64 %u

# Fail on latches, loops, undriven and multiply driven nets
step select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
step check -assert
step tee -q -o build/elab_${top}_$build.stat stat
