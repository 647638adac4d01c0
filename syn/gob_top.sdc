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

# Read the arrival of every port between units
# The arrival is the input delay of the taking unit, and the driving unit's output delay is the
# period plus the wire allowance less the arrival, so the two units on either side of the port
# never take more than one period plus the allowance between them. A port that the generated
# table lacks is split evenly.
set budget_file [file join [file dirname [info script]] port_budgets.tcl]
source $budget_file
if {$port_budget_period != $clock_period} {
  error "port budgets: $budget_file is for $port_budget_period ps, not $clock_period ps"
}
set wire_budget   $port_budget_wire
set between_logic [expr {($clock_period + $wire_budget) / 2.0}]
set arrivals [dict create]
foreach row $port_budget_arrivals {
  dict lappend arrivals [lindex $row 0] [lrange $row 1 3]
}
set missing_ports 0

proc port_arrival {name} {
  global arrivals between_logic missing_ports
  set base $name
  set bit -1
  regexp {^(.*)\[([0-9]+)\]$} $name -> base bit
  if {[dict exists $arrivals $base]} {
    foreach range [dict get $arrivals $base] {
      if {$bit >= [lindex $range 0] && $bit <= [lindex $range 1]} {
        return [lindex $range 2]
      }
    }
  }
  incr missing_ports
  return $between_logic
}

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
foreach {direction ports} [list input $unit_inputs output $unit_outputs] {
  set groups [dict create]
  foreach port $ports {
    dict lappend groups [port_arrival [get_full_name $port]] $port
  }
  dict for {arrival group} $groups {
    if {$direction eq "input"} {
      set_input_delay -max $arrival -clock clk $group
      set_input_delay -min $hold_budget -clock clk $group
    } else {
      set_output_delay -max [expr {$clock_period + $wire_budget - $arrival}] -clock clk $group
      set_output_delay -min $hold_budget -clock clk $group
    }
  }
}
if {$missing_ports > 0} {
  puts "port budgets: $missing_ports port bits are not in $budget_file and are split evenly"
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
