# Layout timing constraints

# Times in picoseconds and loads in femtofarads, the units of the ASAP7 cell libraries
set clock_period 2350
set clock_port   clk

# Core clock, 425 MHz
create_clock -name clk -period $clock_period [get_ports $clock_port]

# Time the ports against a virtual copy of the clock
# The router gives the virtual clock the arrival of the tree at this unit's registers, so a port
# is timed as if the unit on its other side had a tree like this one. Against the bare edge every
# input would need hold buffers for the whole insertion delay of the tree.
create_clock -name port_clk -period $clock_period

# Allow for jitter only, because the layout times the real clock tree
set_clock_uncertainty 50 [get_clocks {clk port_clk}]

# Sort the ports into block ports and ports between units
set block_ports {rst_n s_axis_* m_axis_* s_axil_* irq}
set inputs       [all_inputs -no_clocks]
set block_inputs {}
set unit_inputs  {}
foreach port $inputs {
  set name [get_full_name $port]
  set found 0
  foreach pattern $block_ports {
    if {[string match $pattern $name]} {
      set found 1
      break
    }
  }
  if {$found} {
    lappend block_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
set block_outputs {}
set unit_outputs  {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set found 0
  foreach pattern $block_ports {
    if {[string match $pattern $name]} {
      set found 1
      break
    }
  }
  if {$found} {
    lappend block_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# Give the logic beyond a block port 30% of the period
# The feed handler, the strategy engines and the control master register their AXI signals, and
# the reset comes from a register outside the block.
set block_budget [expr {0.30 * $clock_period}]

# Split the period at every port between two units
# A unit may drive or take such a port through logic, so neither side can count on a register
# at the other. Each side gets half of the period less a 10% allowance for the wire between the
# units and the skew between their clock trees, so the output delay of the driving unit and the
# input delay of the taking unit add up to 110% of the period. A path from such an input to such
# an output in one unit cannot meet these budgets, so it must be registered.
set wire_budget [expr {0.10 * $clock_period}]
set unit_budget [expr {($clock_period + $wire_budget) / 2.0}]

# Time hold from the clock edge at every port
# The minimum delays of 0 take the neighbour's clock-to-output as nothing and ask nothing beyond
# the edge at an output, so hold composes across two layouts as long as the clock reaches the
# registers of every unit at the same time.
set hold_budget 0

# Apply the delays
if {[llength $block_inputs] > 0} {
  set_input_delay -max $block_budget -clock port_clk $block_inputs
  set_input_delay -min $hold_budget -clock port_clk $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -max $block_budget -clock port_clk $block_outputs
  set_output_delay -min $hold_budget -clock port_clk $block_outputs
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -max $unit_budget -clock port_clk $unit_inputs
  set_input_delay -min $hold_budget -clock port_clk $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -max $unit_budget -clock port_clk $unit_outputs
  set_output_delay -min $hold_budget -clock port_clk $unit_outputs
}

# Drive and load the ports as a neighbouring block would
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]
