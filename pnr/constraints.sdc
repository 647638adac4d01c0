# Layout timing constraints

# Times in picoseconds and loads in femtofarads, the units of the ASAP7 cell libraries
set clock_period 2350
set clock_port   clk

# Core clock, 425 MHz
create_clock -name clk -period $clock_period [get_ports $clock_port]

# Allow for jitter only, because the layout times the real clock tree
set_clock_uncertainty 50 [get_clocks clk]

# Give the logic on the far side of every port 30% of the period
# The neighbouring units, the feed handler, the strategy engines and the control master all
# register what they send and what they take, so 30% covers their clock-to-output or setup time,
# the wire to this block and the skew between the two clock trees.
set io_budget [expr {0.30 * $clock_period}]
set inputs    [all_inputs -no_clocks]
set_input_delay  $io_budget -clock clk $inputs
set_output_delay $io_budget -clock clk [all_outputs]

# Drive and load the ports as a neighbouring block would
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]
