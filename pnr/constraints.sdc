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

# Share the period along each path between units
# A register at an end of the path takes 10% for its clock-to-output or setup time and the port
# buffers, every crossing between two units takes 10% for the wire and the skew between their
# clock trees, and the units with logic on the path share the rest equally.
set wire_budget     [expr {0.10 * $clock_period}]
set register_budget [expr {0.10 * $clock_period}]
set two_units       [expr {($clock_period - $wire_budget) / 2.0}]
set after_register  [expr {($clock_period - $register_budget - 2 * $wire_budget) / 2.0}]
set after_block     [expr {($clock_period - $block_budget - $register_budget - 2 * $wire_budget) / 2.0}]
set three_units     [expr {($clock_period - 2 * $wire_budget) / 3.0}]

# Place every port between units in the cycle
# The arrival is the input delay of the taking unit. The driving unit's output delay is the period
# plus the wire allowance less the arrival, so the two units on either side of the port never take
# more than one period plus the allowance between them.
set from_register   [expr {$register_budget + $wire_budget}]
set between_logic   [expr {$two_units + $wire_budget}]
set into_register   [expr {$clock_period - $register_budget}]
set after_handshake [expr {$block_budget + $after_block + $wire_budget}]
set through_unit    [expr {$from_register + $after_register + $wire_budget}]
set first_of_three  [expr {$three_units + $wire_budget}]
set second_of_three [expr {2 * ($three_units + $wire_budget)}]

# Ports on a path through a unit, or with a register at one end
# The issue mux drives the first slot of pipe.s, and the slot registers drive the others.
set slot_stages 14
set port_arrivals [list \
  eng.req*                $from_register \
  evt.valid               $from_register \
  evt.evt*                $from_register \
  bookst.sweep_book*      $from_register \
  bookst.far_sweep_book*  $from_register \
  bookst.rc_book*         $from_register \
  refill.req              $from_register \
  refill.side             $from_register \
  refill.book*            $from_register \
  refill.rrow*            $from_register \
  eng.cmd*                $first_of_three \
  book.lane_book*         $first_of_three \
  book.lane_pick*         $first_of_three \
  book.other_book*        $first_of_three \
  evt.beat_accept         $after_handshake \
  evt.replace_accept      $after_handshake \
  evt.clear_accept        $after_handshake \
  evt.held_not_clear      $after_handshake \
  lvleng.rdata*           $through_unit \
  lvleng.fill_data*       $through_unit \
  rc.merge_*              $through_unit \
  bookst.sweep_epoch*     $through_unit \
  bookst.far_sweep_epoch* $through_unit \
  bookst.rc_epoch*        $through_unit \
  refill.gnt              $through_unit \
  bookst.epoch_s3*        $second_of_three \
  ord.*                   $into_register \
  evt.accept_next         $into_register]
set slot_ports [get_ports -quiet {pipe.s[*]}]
set slot_bits  [expr {[llength $slot_ports] / $slot_stages}]

proc port_arrival {name} {
  global port_arrivals slot_stages slot_bits from_register second_of_three between_logic
  if {[regexp {^pipe\.s\[([0-9]+)\]$} $name -> bit]} {
    if {$bit >= ($slot_stages - 1) * $slot_bits} {
      return $second_of_three
    }
    return $from_register
  }
  foreach {pattern arrival} $port_arrivals {
    if {[string match $pattern $name]} {
      return $arrival
    }
  }
  return $between_logic
}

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
foreach {direction ports} [list input $unit_inputs output $unit_outputs] {
  set groups [dict create]
  foreach port $ports {
    dict lappend groups [port_arrival [get_full_name $port]] $port
  }
  dict for {arrival group} $groups {
    if {$direction eq "input"} {
      set_input_delay -max $arrival -clock port_clk $group
      set_input_delay -min $hold_budget -clock port_clk $group
    } else {
      set_output_delay -max [expr {$clock_period + $wire_budget - $arrival}] -clock port_clk $group
      set_output_delay -min $hold_budget -clock port_clk $group
    }
  }
}

# Drive and load the ports as a neighbouring block would
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]
