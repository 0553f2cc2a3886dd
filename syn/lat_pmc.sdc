# Latina-PMC timing constraints
current_design lat_pmc

# Controller clock, 400 MHz (ASAP7 libraries work in picoseconds)
set clk_period 2500.0
create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 100.0 [get_clocks clk]

# Synchronous inputs
# The detectors, sensors, cores and the APB bridge launch from their own
# flops on this clock and cross some routing to reach the block, so 30% of
# the period is given to them. The minimum covers a neighbour placed close by.
set sync_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $sync_inputs
set_input_delay -clock clk -min 50.0 $sync_inputs

# Outputs
# Every output is registered here, and the core ports cross the die to the
# farthest core, so 30% of the period is left for the wire and the capture
# setup. The minimum is the hold time of a capture flop next to the block.
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 20.0 [all_outputs]

# Asynchronous acknowledges
# The regulator and PLL acknowledges come from other clock domains and land
# only on the first flop of their two-flop synchronizer, which is there to
# absorb any arrival time, so they carry no timing.
set async_inputs [concat [get_ports {i_vreg_ack[*]}] [get_ports {i_pll_ack[*]}]]
set_false_path -from $async_inputs

# Drive and load
set_load 2.0 [all_outputs]
