# Block constraints

# Clock at 600 MHz, in picoseconds
set period 1667
create_clock -name clk -period $period [get_ports clk_i]

# Port budgets
# Every port faces a registered on-die neighbour (the beamformer stream, the AXI interconnect, the
# APB bridge and the baseband buffer). Give the neighbour 30% of the cycle for its clock-to-output
# delay, its own logic and the wire, and keep 70% for the block.
set port_delay [expr {0.3 * $period}]
set inputs [all_inputs -no_clocks]
set_input_delay $port_delay -clock clk $inputs
set_output_delay $port_delay -clock clk [all_outputs]

# Drive inputs from a small buffer and load outputs with four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# The reset input is asynchronous and reaches only the reset synchronizer, so it has no data path.
set_false_path -from [get_ports rst_ni]
