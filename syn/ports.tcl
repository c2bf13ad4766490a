# Port budgets

# Port delays as shares of the period spent outside the design. A block port faces a registered
# neighbour that takes 30% of the cycle. Between two units the driver keeps 30% and the receiver
# 70%, so an output that feeds another unit leaves from a register or through little logic.
set block_delay 0.3
set unit_input_delay 0.3
set unit_output_delay 0.7

# Ports of nsp_top, which face the beamformer stream, the AXI interconnect, the APB bridge and the
# baseband buffer. A unit alone keeps the block rule on the ports of these kinds.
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

# Sort the ports by kind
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

# Give every port its maximum delay
set delay(input,block) $block_delay
set delay(input,unit) $unit_input_delay
set delay(output,block) $block_delay
set delay(output,unit) $unit_output_delay
foreach kind {block unit} {
  if {[llength $members(input,$kind)] > 0} {
    set_input_delay -max [expr {$delay(input,$kind) * $period}] -clock clk $members(input,$kind)
  }
  if {[llength $members(output,$kind)] > 0} {
    set_output_delay -max [expr {$delay(output,$kind) * $period}] -clock clk \
      $members(output,$kind)
  }
}

# Drive inputs from a small buffer and load outputs with four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# The block's reset input is asynchronous and reaches only the reset synchronizer, so it has no
# data path. A unit's rst_ni is the synchronizer's output, a unit input launched by a flop on
# clk_i, and keeps its delays so that its release is timed where recovery and removal are.
if {[current_design] eq "nsp_top"} {
  set_false_path -from [get_ports rst_ni]
}
