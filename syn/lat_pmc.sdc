# Latina-PMC timing constraints
# One file serves the whole block (make synth) and every layout partition
# (make pnr). A partition's ports are either ports of the block, passed to
# the unit by a wire, or wires to another unit.
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design lat_pmc
}

# Controller clock, 400 MHz (ASAP7 libraries work in picoseconds)
# The 100 ps setup uncertainty covers jitter and the skew of a clock tree
# that is not yet built. In a partition it also covers the skew between the
# clock trees of two partitions, which are built apart. Jitter does not
# reach a hold check, which launches and captures on one edge, so the hold
# uncertainty of 30 ps covers that skew alone.
set clk_period 2500.0
create_clock -name clk -period $clk_period [get_ports i_clk]

# Until the tree is built every flop is given the insertion delay of a
# partition's tree (150 ps at the slow corner, 70 ps at the fast one), and
# the flow replaces it with the built tree's.
set_clock_latency -max 150.0 [get_clocks clk]
set_clock_latency -min 70.0 [get_clocks clk]
set_clock_uncertainty -setup 100.0 [get_clocks clk]
set_clock_uncertainty -hold 30.0 [get_clocks clk]

# Port delays are timed from the clock at one register of the partition, so
# they follow its own tree's insertion delay like the flops beyond the port,
# whose tree is balanced to the same delay at the block's clock pin. Timed
# from the ideal edge instead, every input would need hold buffers for the
# whole insertion delay. A partition without a register is timed from the
# ideal edge.
set reference {}
set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# Ports of the block
set block_patterns {
  i_rst_n
  i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*
  o_prdata* o_pready o_pslverr o_irq
  i_drp_code* i_tlm_valid* i_tlm_data* i_core_pg* i_issue_rate*
  i_cur_valid* i_cur_sample* i_therm_valid* i_therm_code*
  o_core_thr_level* o_core_thr_update* o_core_pstate* o_core_pstate_update*
  o_core_epoch* o_vreg_req* o_vreg_code* o_pll_req* o_pll_code*
}
set block_inputs {}
set block_outputs {}
foreach pattern $block_patterns {
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] eq "input"} {
      lappend block_inputs $port
    } else {
      lappend block_outputs $port
    }
  }
}

# Acknowledges from the regulators and PLLs
# They come from other clock domains and reach only the first flop of their
# two-flop synchronizer (through its reset gate), which is there to absorb
# any arrival time, so they carry no timing. In the block they are the
# acknowledge ports and in a synchronizer partition its asynchronous input.
# Elsewhere a port of that name is the synchronizer's output and is timed.
if {$design eq "lat_pmc"} {
  set async_inputs [get_ports -quiet {i_vreg_ack* i_pll_ack*}]
} else {
  set async_inputs [get_ports -quiet {i_async*}]
}

set unit_inputs {}
set unit_outputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $block_inputs $port] < 0 && [lsearch -exact $async_inputs $port] < 0} {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  if {[lsearch -exact $block_outputs $port] < 0} {
    lappend unit_outputs $port
  }
}

# Block inputs
# The detectors, sensors, cores, the APB bridge and the chip's reset
# synchronizer launch from their own flops on this clock and cross some
# routing to reach the block, so 30% of the period is given to them at most.
# The reset is a synchronous input like the others and reaches every
# partition by this budget. The minimum of 20 ps is the
# clock-to-output time of a launching flop at the fast corner.
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk {*}$reference -max [expr {0.30 * $clk_period}] $block_inputs
  set_input_delay -clock clk {*}$reference -min 20.0 $block_inputs
}

# Block outputs
# The core ports cross the die to the farthest core, so 30% of the period
# is left for the wire and the capture setup. The minimum of -20 ps keeps
# every output steady for 20 ps after the edge, the clock-to-output time
# that the inputs assume.
# Every output is driven by a flop except the APB response. The bridge
# expects o_pready, o_pslverr and o_prdata in the access phase itself, so
# they are decoded from i_psel, i_penable, i_pwrite, i_pstrb, i_pprot and
# the address decoded in the setup phase. That path is bounded by the input
# and output budgets above and leaves 40% of the period to the block.
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk {*}$reference -max [expr {0.30 * $clk_period}] $block_outputs
  set_output_delay -clock clk {*}$reference -min -20.0 $block_outputs
}

# Wires between units
# A wire between two units settles at a fixed fraction of the period, the
# same on both sides. The sending partition must settle it by then (output
# delay of the rest of the period) and the receiving one has the rest of the
# period after it (input delay of the fraction), so a path across two
# partitions that each meet their budgets meets the period.
# Most units send from a flop, so a wire settles by 20% of the period
# (clock-to-output and a buffer to the partition edge). The wires below are
# decoded in the cycle itself and settle later. Each fraction is the arrival
# seen in the partition's synthesis with some margin, and the names cover
# both ends of the wire. The clear strobes are the write strobe (45%) gated
# by the address decode. The drop-count clear reaches its port by 47% of the
# period in the synthesis of lat_regs_evt and settles by 55%. The regulator
# and PLL error clears also take the clear mask, and the write strobe is
# buffered out to one gate per domain, so they reach their ports by 56% in
# the synthesis of lat_regs_direct in both builds and settle by 65%.
set settle_table {
  0.30 {lat_cut_u_tables__i_alloc_target*
        lat_cut_u_level__i_start lat_cut_u_ptab__i_start lat_cut_u_rail_price__i_pstate*
        lat_cut_u_level__i_weight* lat_cut_u_level__i_floor* lat_cut_u_level__i_ceil*
        lat_cut_u_ptab__i_pcoef* lat_cut_u_ptab__i_vsq*
        lat_cut_u_rail_price__i_pcoef*
        lat_cut_u_ptab__o_done lat_cut_u_level__o_done o_busy i_dvfs_busy
        lat_cut_u_publish__i_handover}
  0.40 {lat_cut_u_publish__i_start}
  0.40 {lat_cut_u_rail_price__i_vsq*}
  0.35 {lat_cut_u_tables__o_value* lat_cut_u_tables__o_base*
        lat_cut_u_gb__o_table_value* lat_cut_u_gb__o_table_base*}
  0.36 {lat_cut_u_tables__i_addr* lat_cut_u_limits__i_addr* lat_cut_u_direct__i_addr*
        lat_cut_u_evt__i_addr* lat_cut_u_warn__i_addr* lat_cut_u_gb__i_addr*}
  0.42 {lat_cut_u_evt__i_read_setup}
  0.45 {lat_cut_u_direct__i_clear_mask* lat_cut_u_evt__i_set_mask*}
  0.45 {lat_cut_u_tables__i_setup lat_cut_u_tables__i_write lat_cut_u_limits__i_write
        lat_cut_u_direct__i_write lat_cut_u_evt__i_write lat_cut_u_warn__i_write
        lat_cut_u_gb__i_setup lat_cut_u_gb__i_write}
  0.50 {lat_cut_u_tables__i_write_value* lat_cut_u_limits__i_write_value*
        lat_cut_u_direct__i_write_value* lat_cut_u_warn__i_write_value*
        lat_cut_u_gb__i_write_value* lat_cut_u_gb__i_load}
  0.50 {o_cur_trip* i_cur_trip* o_therm_over* i_therm_over* o_ps_gnt* i_ps_gnt*
        o_short_boundary i_short_boundary o_long_boundary i_long_boundary
        o_head* i_evt_head* o_overflow i_evt_overflow
        lat_cut_u_tables__i_load i_load}
  0.55 {lat_cut_u_est_*__o_hit lat_cut_u_alloc_*__o_hit lat_cut_u_alloc_*__o_read_only}
  0.55 {o_evt_drop_clear i_drop_clear}
  0.60 {lat_cut_u_limits__i_load*}
  0.65 {o_vreg_err_clr* i_vreg_err_clr* o_pll_err_clr* i_pll_err_clr*}
  0.70 {lat_cut_u_tables__o_hit lat_cut_u_tables__o_read_only lat_cut_u_tables__o_lock*
        lat_cut_u_limits__o_hit lat_cut_u_limits__o_group* lat_cut_u_limits__o_lock*
        lat_cut_u_limits__o_length lat_cut_u_limits__o_value* lat_cut_u_limits__o_base*
        lat_cut_u_direct__o_hit lat_cut_u_direct__o_read_only lat_cut_u_direct__o_vf_entry
        lat_cut_u_direct__o_lock* lat_cut_u_direct__o_value*
        lat_cut_u_evt__o_hit lat_cut_u_evt__o_read_only lat_cut_u_evt__o_value*
        lat_cut_u_warn__o_hit lat_cut_u_warn__o_read_only lat_cut_u_warn__o_lock*
        lat_cut_u_gb__o_hit lat_cut_u_gb__o_read_only lat_cut_u_gb__o_shadowed
        lat_cut_u_gb__o_vf_entry lat_cut_u_gb__o_lock*}
  0.75 {o_evt_pop i_pop}
  0.78 {lat_cut_u_warn__o_value* lat_cut_u_gb__o_value*}
}
# Ports of the register sub-blocks as partitions, named from their own side.
# The decode of each sub-block is read from the address in the setup phase
# and registered in lat_regs, so it settles late. lat_regs refuses a write in
# the setup phase and registers the refusal, so the write strobe of the
# access phase, like the setup strobe, reaches its ports by 38% of the
# period in its synthesis. The write value merges the write data with the
# table read, which arrives at 35%, and settles by 50%. The clear and set
# masks are the write data under the byte strobes, one gate after the
# block's input budget, and the read strobe is three gates after PSEL,
# PENABLE and PWRITE. The lock bits of the event sub-block are flops and
# keep the default. The warning sub-block decodes and reads in the setup
# phase like the direct one, so it takes the same budgets, except that its
# read value settles at 78%. Its read selects one of 91 words (48 of them
# counters) and needed 766 ps from the address in its first routed layout,
# 16 ps more than the 70% budget leaves, while lat_regs only passes the value
# through its decode to the read flops. The guardband sub-block reads like
# the warning one and holds its two table reads in flops like the table
# block.
if {$design in {lat_regs_tables lat_regs_limits lat_regs_direct lat_regs_evt lat_regs_warn
    lat_regs_gb}} {
  lappend settle_table 0.36 {i_addr*} 0.42 {i_read_setup} \
    0.45 {i_clear_mask* i_set_mask* i_write} 0.50 {i_write_value*} \
    0.70 {o_hit o_read_only o_group* o_length o_vf_entry o_shadowed}
  if {$design ne "lat_regs_evt"} {
    lappend settle_table 0.70 {o_lock*}
  }
}
# The table sub-blocks hold their read of the setup phase in flops. The OR of
# the five reaches the ports of lat_regs_tables by 31% of the period in its
# synthesis and settles by 35%. The other sub-blocks read in the setup
# phase.
if {$design eq "lat_regs_tables"} {
  lappend settle_table 0.30 {i_alloc_target*} 0.35 {o_value* o_base*} 0.45 {i_setup}
} elseif {$design in {lat_regs_limits lat_regs_direct lat_regs_evt}} {
  lappend settle_table 0.70 {o_value* o_base*}
} elseif {$design eq "lat_regs_warn"} {
  lappend settle_table 0.78 {o_value*}
} elseif {$design eq "lat_regs_gb"} {
  lappend settle_table 0.35 {o_table_value* o_table_base*} 0.45 {i_setup} 0.78 {o_value*}
}
# The limit loads are the window boundaries (50%) gated by the pending
# commit groups
if {$design eq "lat_regs_limits"} {
  lappend settle_table 0.60 {i_load*}
}
# Ports of the five table sub-blocks, named from their own side. The hit
# and read-only flags are decoded from the address, which arrives at 36%,
# and reach the ports by 48% of the period in the routed price table, so
# they settle by 55%. That leaves the OR of the five in lat_regs_tables,
# which takes about 180 ps with its port buffers, the time to its own 70%.
# The read itself is registered at the end of the setup phase and leaves a
# flop.
if {[lsearch -exact {lat_regs_est_weight lat_regs_est_leak lat_regs_alloc_domain
    lat_regs_alloc_bound lat_regs_alloc_price} $design] >= 0} {
  lappend settle_table 0.30 {i_alloc_target*} 0.36 {i_addr*} \
    0.45 {i_setup i_write} 0.50 {i_write_value*} 0.55 {o_hit o_read_only}
}
if {$design eq "lat_alloc_level"} {
  lappend settle_table 0.30 {i_start i_weight* i_floor* i_ceil* o_done}
}
if {$design eq "lat_alloc_ptab"} {
  lappend settle_table 0.30 {i_start i_pcoef* i_vsq* o_done}
}
# The ivr run start is the grant gated by the publish stage's idle flag.
# It settles at 40% because the grant reaches the allocator front at 20% and
# crosses its whole die to the publish pins, while the publish stage only
# loads its phase register from the start.
if {$design eq "lat_alloc_publish"} {
  lappend settle_table 0.30 {i_handover} 0.40 {i_start}
}
# The rail build's voltage terms are the squared-voltage table selected by
# each rail's guardband level in the allocator front. The table comes from
# the register block at 20% and the select crosses the front's whole die, so
# at 30% the front's global route left 79 ps of negative slack in make pnr.
# They settle at 40%, because the price stage only registers them through
# its P-state select.
if {$design eq "lat_alloc_rail_price"} {
  lappend settle_table 0.30 {i_pstate* i_pcoef*} 0.40 {i_vsq*}
}

set settled {}
foreach {fraction patterns} $settle_table {
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      if {[lsearch -exact $unit_inputs $port] >= 0} {
        set_input_delay -clock clk {*}$reference -max [expr {$fraction * $clk_period}] $port
        lappend settled $port
      } elseif {[lsearch -exact $unit_outputs $port] >= 0} {
        set_output_delay -clock clk {*}$reference -max [expr {(1.0 - $fraction) * $clk_period}] $port
        lappend settled $port
      }
    }
  }
}
foreach port $unit_inputs {
  if {[lsearch -exact $settled $port] < 0} {
    set_input_delay -clock clk {*}$reference -max [expr {0.20 * $clk_period}] $port
  }
}
foreach port $unit_outputs {
  if {[lsearch -exact $settled $port] < 0} {
    set_output_delay -clock clk {*}$reference -max [expr {0.80 * $clk_period}] $port
  }
}

# For hold, a unit output must stay steady for 20 ps after the edge (the
# minimum output delay of -20 ps), and a unit input is taken to change 20 ps
# after the edge at the earliest, so the two sides agree.
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk {*}$reference -min 20.0 $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock clk {*}$reference -min -20.0 $unit_outputs
}

if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# Drive and load
# Every output is taken to carry 2 fF, the input of a buffer at the block
# edge or at the next unit and a short wire.
set_load 2.0 [all_outputs]
