# Unit layout constraints

# Clock at 600 MHz, in picoseconds
set period 1667
create_clock -name clk -period $period [get_ports clk_i]

# Classify the ports and give them the maximum delays, drive and load of make synth
source $::env(PNR_REPO)/syn/ports.tcl

# A neighbour's flops, the reset synchronizer's among them, hang on the same clock tree, so their
# earliest launch follows the tree's insertion delay. The flow times both corners against one
# constraint set, so it takes the shorter insertion delay, that of the fast corner, as a layout of
# the unit measured it. A unit not yet laid out takes the shortest of these. The sign-off replaces
# the value at each corner by the insertion delay that it measures there.
set insertion_delay_fast_of {
  nsp_cluster_store 111.6
  nsp_fdmt_far_items 304.6
}
set insertion_delay_fast [tcl::mathfunc::min {*}[dict values $insertion_delay_fast_of]]
if {[dict exists $insertion_delay_fast_of [current_design]]} {
  set insertion_delay_fast [dict get $insertion_delay_fast_of [current_design]]
}
set_input_delay -min $insertion_delay_fast -clock clk $inputs

# An output must hold 3% of the cycle past the edge to cover the neighbour's hold time
set_output_delay -min [expr {-0.03 * $period}] -clock clk $outputs
