# Unit layout constraints

# Clock at 600 MHz, in picoseconds
set period 1667
create_clock -name clk -period $period [get_ports clk_i]

# Classify the ports and give them the maximum delays, drive and load of make synth
source $::env(PNR_REPO)/syn/ports.tcl

# A neighbour's flops, the reset synchronizer's among them, hang on the same clock tree, so their
# earliest launch follows the tree's insertion delay. The flow times both corners against one
# constraint set, so it takes the shorter insertion delay, that of the fast corner, as the sign-off
# of the routed nsp_cluster_store measured it below, against 180.0 ps at the slow corner. The
# sign-off replaces the value at each corner by the insertion delay that it measures there.
set insertion_delay_fast 111.6
set_input_delay -min $insertion_delay_fast -clock clk $inputs

# An output must hold 3% of the cycle past the edge to cover the neighbour's hold time
set_output_delay -min [expr {-0.03 * $period}] -clock clk $outputs
