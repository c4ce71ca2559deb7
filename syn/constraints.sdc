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

# Time the ports against the clock at a reference register
# The neighbours are clocked from the same root through a tree balanced to the
# same insertion delay as ours, at each corner: about 560 ps at the slow
# corner and 260 to 330 ps at the fast one. Both corners read these same
# constraints, so a latency on a virtual clock would be one figure for both,
# and output hold at the fast corner would be checked against the slow
# corner's edge. The port delays are instead taken from the clock's arrival at
# the last stage of the core reset synchronizer, which is one sink of our own
# tree. It carries the ideal latency above until the clock tree is built, and
# the propagated arrival of each corner after that. Synthesis finds no such
# pin before mapping and times the ports from the ideal clock, which gives the
# same budgets.
set reference_pin [get_pins {u_reset_sync.sync_q*1*/CLK}]

# Widen hold at the reference by the spread of the tree
# A neighbour's register can see the edge as much later than the reference as
# the tree spreads at the fast corner (70 ps), so outputs keep that on top of
# the hold uncertainty. Uncertainty on a pin replaces that of the clock, so
# setup is given again. The synchronizer's own last stage is held to the same
# margin, which costs it a few hold buffers.
set tree_spread 70
set_clock_uncertainty -setup $setup_uncertainty $reference_pin
set_clock_uncertainty -hold [expr {$hold_uncertainty + $tree_spread}] $reference_pin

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
set_input_delay -max $input_delay_max -clock clk_i -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock clk_i -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk_i -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i -reference_pin $reference_pin [all_outputs]

# Port environment
# Each input is driven by a neighbour's output buffer, and each output drives a
# neighbour's input pin through a short wire (about 20 um on the middle
# layers, 3 fF, with 1 fF of pin). The transition limit at every port keeps
# the edges that the neighbour sees, or drives into our input nets, within
# what its own timing assumes, at a little under half of the library's
# default limit.
set port_drive_cell BUFx2_ASAP7_75t_R
set port_load 4
set port_max_transition 150
set_driving_cell -lib_cell $port_drive_cell -pin Y $data_inputs
set_load $port_load [all_outputs]
set_max_transition $port_max_transition [concat $data_inputs [all_outputs]]

# The reset is asserted and released with no relation to clk_i. Its release is
# retimed by the reset synchronizer in the top level, so no path from the port
# is timed.
set_false_path -from [get_ports rst_ni]
