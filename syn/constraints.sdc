# Block constraints

# Clock at 600 MHz, in picoseconds
set period 1667
create_clock -name clk -period $period [get_ports clk_i]

# Classify the ports and give them their maximum delays, drive and load
source syn/ports.tcl

# Set every minimum delay to zero, because a neighbour's register may sit at the port with no logic
# or wire in between
set_input_delay -min 0 -clock clk $inputs
set_output_delay -min 0 -clock clk $outputs
