# Block constraints

# Clock at 600 MHz, in picoseconds
set period 1667
create_clock -name clk -period $period [get_ports clk_i]

# Port delays as shares of the period spent outside the design. A block port faces a registered
# neighbour that takes 30% of the cycle. Between two units the driver keeps 30% and the receiver
# 70%, so an output that feeds another unit leaves from a register or through little logic.
set block_delay 0.3
set unit_input_delay 0.3
set unit_output_delay 0.7

# Ports of nsp_top, which face the beamformer stream, the AXI interconnect, the APB bridge and the
# baseband buffer. A unit synthesized alone keeps the block rule on the ports of these kinds.
set block_port_names {
  s_axis_* m_axi_* psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i pready_o prdata_o
  pslverr_o trig_valid_o trig_ready_i trig_data_o irq_o
}

# Tell block ports from unit ports, taking each bit of a bus by the bus's name
proc block_port {port} {
  global block_port_names
  if {[current_design] eq "nsp_top"} {
    return 1
  }
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  foreach pattern $block_port_names {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach kind {block unit} {
  set members(input,$kind) {}
  set members(output,$kind) {}
}
foreach port $inputs {
  lappend members(input,[expr {[block_port $port] ? "block" : "unit"}]) $port
}
foreach port $outputs {
  lappend members(output,[expr {[block_port $port] ? "block" : "unit"}]) $port
}

# Give every port its maximum delay. The minimum is zero, because a neighbour's register may sit
# at the port with no logic or wire in between.
set delay(input,block) $block_delay
set delay(input,unit) $unit_input_delay
set delay(output,block) $block_delay
set delay(output,unit) $unit_output_delay
foreach kind {block unit} {
  if {[llength $members(input,$kind)] > 0} {
    set_input_delay -max [expr {$delay(input,$kind) * $period}] -clock clk $members(input,$kind)
    set_input_delay -min 0 -clock clk $members(input,$kind)
  }
  if {[llength $members(output,$kind)] > 0} {
    set_output_delay -max [expr {$delay(output,$kind) * $period}] -clock clk \
      $members(output,$kind)
    set_output_delay -min 0 -clock clk $members(output,$kind)
  }
}

# Drive inputs from a small buffer and load outputs with four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# The reset input is asynchronous and reaches only the reset synchronizer, so it has no data path.
set_false_path -from [get_ports rst_ni]
