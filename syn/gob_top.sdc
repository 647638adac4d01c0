# Gairdner-OBE timing constraints

# Times in picoseconds and loads in femtofarads, the units of the ASAP7 cell libraries
set clock_period 2350
set clock_port   clk
set reset_port   rst_n

# Core clock, 425 MHz
create_clock -name clk -period $clock_period [get_ports $clock_port]

# Allow for jitter and for skew of a clock tree that does not exist yet
set_clock_uncertainty 120 [get_clocks clk]
set_clock_transition 25 [get_clocks clk]

# Sort the ports into block ports and ports between units, which a unit synthesized alone has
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
# Neither unit can count on a register at the other, so each gets half of the period less a 10%
# allowance for the wire and the skew between the two clock trees, and the two delays add up to
# 110% of the period. The layout constraints use the same split.
set wire_budget [expr {0.10 * $clock_period}]
set unit_budget [expr {($clock_period + $wire_budget) / 2.0}]

# Time hold from the clock edge at every port
set hold_budget 0

# Apply the delays
if {[llength $block_inputs] > 0} {
  set_input_delay -max $block_budget -clock clk $block_inputs
  set_input_delay -min $hold_budget -clock clk $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -max $block_budget -clock clk $block_outputs
  set_output_delay -min $hold_budget -clock clk $block_outputs
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -max $unit_budget -clock clk $unit_inputs
  set_input_delay -min $hold_budget -clock clk $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -max $unit_budget -clock clk $unit_outputs
  set_output_delay -min $hold_budget -clock clk $unit_outputs
}

# Drive and load the ports as a neighbouring block would
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# Buffer wide nets as the layout will, so the reported paths carry realistic loads
set_max_fanout 24 [current_design]

# Time no path from the reset until the layout has buffered it.
# Before placement rst_n reaches every control register through one unbuffered net, and its
# delay would hide the real paths. Set time_reset to 1 before reading this file once the reset
# tree exists.
if {![info exists ::time_reset] || !$::time_reset} {
  set_false_path -from [get_ports $reset_port]
}
