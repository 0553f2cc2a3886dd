# Latina-PMC timing constraints
current_design lat_pmc

# Controller clock, 400 MHz (ASAP7 libraries work in picoseconds)
# The 100 ps uncertainty covers jitter and the skew of a clock tree that is
# not yet built.
set clk_period 2500.0
create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 100.0 [get_clocks clk]

# Synchronous inputs
# The detectors, sensors, cores and the APB bridge launch from their own
# flops on this clock and cross some routing to reach the block, so 30% of
# the period is given to them at most. The minimum of 50 ps is the
# clock-to-output time of a launching flop placed next to the block.
set sync_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $sync_inputs
set_input_delay -clock clk -min 50.0 $sync_inputs

# Outputs
# The core ports cross the die to the farthest core, so 30% of the period
# is left for the wire and the capture setup. The minimum of 20 ps is the
# shortest wire to a capture flop next to the block beyond that flop's hold
# time.
# Every output is driven by a flop except the APB response. The bridge
# expects o_pready, o_pslverr and o_prdata in the access phase itself, so
# they are decoded from i_psel, i_penable, i_pwrite, i_pstrb, i_pprot and
# the address decoded in the setup phase. That path is bounded by the input
# and output budgets above and leaves 40% of the period to the block.
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 20.0 [all_outputs]

# Asynchronous acknowledges
# The regulator and PLL acknowledges come from other clock domains and reach
# only the first flop of their two-flop synchronizer (through its reset
# gate), which is there to absorb any arrival time, so they carry no timing.
set async_inputs [concat [get_ports {i_vreg_ack[*]}] [get_ports {i_pll_ack[*]}]]
set_false_path -from $async_inputs

# Drive and load
# Every output is taken to carry 2 fF, the input of a buffer at the block
# edge and a short wire.
set_load 2.0 [all_outputs]
