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

# Give the logic on the far side of every port 30% of the period.
# The feed handler, the strategy engines and the control master register their AXI signals,
# so 30% covers their clock-to-output or setup time, the wire to the block and clock skew.
set io_budget [expr {0.30 * $clock_period}]
set inputs    [all_inputs -no_clocks]
set_input_delay  $io_budget -clock clk $inputs
set_output_delay $io_budget -clock clk [all_outputs]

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
