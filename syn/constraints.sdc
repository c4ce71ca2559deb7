# Brandenburg-EVB timing constraints

# Core clock at 600 MHz (ASAP7 library units are picoseconds)
set clock_period 1666
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Clock uncertainty
# Setup keeps 50 ps for jitter and for the skew that the ideal clock hides.
# Hold compares one edge at both registers, so jitter drops out, and the built
# tree gives the skew. The 10 ps left covers variation along the clock paths.
# With 50 ps for hold as well, nearly every register of the reduced build
# missed hold after the clock tree was built, and the hold buffers reached the
# repair's limit of a fifth of the cells.
set setup_uncertainty 50
set hold_uncertainty 10
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_i]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_i]

# Expected clock insertion delay at the registers of the reduced build
# The reduced build measured about 560 ps from clk_i to the register clock
# pins at the slow corner after the clock tree was built.
set clock_insertion 560

# Give the ideal clock the same latency before the clock tree is built, so
# that placement and synthesis see the port budgets they will have after it.
# The latency is dropped once the clock is propagated.
set_clock_latency $clock_insertion [get_clocks clk_i]

# Time the ports against a virtual clock of the neighbouring logic
# The neighbours are clocked from the same root through a tree balanced to the
# same insertion delay, so the virtual clock carries it as source latency. A
# latency without -source would be dropped once the clock tree is built, and
# the port paths would again start from the ideal edge. The value is that of
# the slow corner. At the fast corner the tree is shorter (about 330 ps), so
# output hold there is checked against a later edge than the neighbours see,
# and the outputs get hold buffers for it.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks clk_io]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_io]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_io]

# Repair output hold with 50 ps more uncertainty
# After routing, the fast-corner clock reached the output registers about
# 50 ps earlier than the estimate that hold repair worked from. A path between
# registers sees that shift at both ends, a path to an output only at its
# start, so outputs failed hold by up to 28 ps without this margin.
set output_hold_margin 50
set_clock_uncertainty -hold [expr {$hold_uncertainty + $output_hold_margin}] \
  -from [get_clocks clk_i] -to [get_clocks clk_io]

# Port budgets as shares of the period
# The neighbours use at most 30% of the period on either side of the port, so
# the block keeps 70% for its own logic at the slow corner. The shortest path
# outside is one register's clock-to-output time and a short wire, taken as
# 5% of the period, and hold is checked against that at both corners.
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

# Constrain every input and output
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_io $data_inputs
set_input_delay -min $input_delay_min -clock clk_io $data_inputs
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]

# The reset is asserted and released with no relation to clk_i. Its release is
# retimed by the reset synchronizer in the top level, so no path from the port
# is timed.
set_false_path -from [get_ports rst_ni]
