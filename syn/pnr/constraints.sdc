# Unit layout constraints

# Clock at 600 MHz, in picoseconds
set period 1667
create_clock -name clk -period $period [get_ports clk_i]

# Port budgets
# The maximum delays follow the block constraints of make synth, which leave 30% of the cycle to
# the registered neighbour of every port. The neighbour's flops hang on the same clock tree, so
# its earliest launch comes after the tree's insertion delay. Take 20% of the cycle as the minimum
# input delay, because with 0 the inputs failed hold by the unit's own insertion delay. An output
# must hold 3% of the cycle past the edge to cover the neighbour's hold time.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.3 * $period}] -clock clk $inputs
set_input_delay -min [expr {0.2 * $period}] -clock clk $inputs
set_output_delay -max [expr {0.3 * $period}] -clock clk $outputs
set_output_delay -min [expr {-0.03 * $period}] -clock clk $outputs

# Drive inputs from a small buffer and load outputs with four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# A unit's reset comes from the block's reset synchronizer and reaches only asynchronous reset pins.
# Keep it out of the data paths. Its release is not timed in a unit run.
set_false_path -from [get_ports rst_ni]
