Latina-PMC interface specification
==================================

Latina-PMC is a droop-response and power-capping controller for a 64-core
processor. It runs on one controller clock (``i_clk``, 400 MHz) with one
synchronous active-low reset (``i_rst_n``). This document specifies what you
see at its ports and registers. You can verify the block from it without
reading the RTL.

Clock, reset and numbering
--------------------------

Every port is synchronous to ``i_clk`` except ``i_vreg_ack`` and
``i_pll_ack``, which are asynchronous levels and pass a two-flop synchronizer
(two cycles of latency) before any logic reads them. There is one clock
domain, so a reset always resets the whole block. While ``i_rst_n`` is low
every output holds its reset value, ``o_pready`` is low and every input valid
is ignored. The first rising edge with ``i_rst_n`` high is cycle 0 of the
timebase, and an APB access that starts in that cycle is served normally.

Cores are numbered 0 to 63. Cluster ``k`` holds cores ``4k`` to ``4k+3``.
Throttle group ``g`` holds clusters ``4g`` to ``4g+3`` (cores ``16g`` to
``16g+15``). In the rail build group ``g`` is also voltage rail ``g``. In the
ivr build the groups are used only for throttling and rail-current limits.

The two builds differ only in the allocator, the DVFS sequencer and the
width of the regulator and PLL ports.

.. list-table:: Build constants
   :header-rows: 1

   * - Constant
     - rail
     - ivr
   * - Frequency domains, PLLs (``NF``)
     - 16, one per cluster
     - 64, one per core
   * - Voltage domains, regulators (``NV``)
     - 4, one per rail
     - 64, one per core
   * - Allocation domains (``NA``)
     - 16 clusters
     - 64 cores
   * - P-state command address mode
     - cluster
     - core

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Controller clock, synchronous active-low reset
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr``, ``i_pwdata``, ``i_pstrb``, ``i_pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 request
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set
   * - ``i_drp_code``
     - in
     - 16 x 6
     - Detector code per cluster, sampled every cycle
   * - ``o_core_thr_level``, ``o_core_thr_update``
     - out
     - 64 x 3, 64
     - Held throttle level per core, and a one-cycle strobe in the cycle it changes
   * - ``o_core_pstate``, ``o_core_pstate_update``
     - out
     - 64 x 4, 64
     - Held P-state code per core, and a one-cycle strobe in the cycle a command lands
   * - ``o_core_epoch``
     - out
     - 64
     - Epoch strobe per core, high at epoch cycle 3
   * - ``i_tlm_valid``, ``i_tlm_data``, ``i_core_pg``
     - in
     - 64, 64 x 32, 64
     - Telemetry beat per core, core power-gated
   * - ``o_vreg_req``, ``o_vreg_code``, ``i_vreg_ack``
     - out, out, in
     - NV, NV x 8, NV
     - Regulator four-phase request, voltage code and acknowledge
   * - ``o_pll_req``, ``o_pll_code``, ``i_pll_ack``
     - out, out, in
     - NF, NF x 8, NF
     - PLL four-phase request, frequency code and lock acknowledge
   * - ``i_cur_valid``, ``i_cur_sample``
     - in
     - 4, 4 x 12
     - Rail-current sample per rail
   * - ``i_therm_valid``, ``i_therm_code``
     - in
     - 16, 16 x 10
     - Thermal code per cluster

Packed arrays are indexed by core, cluster, rail or domain, element 0 in the
least significant bits.

Timebase and epochs
-------------------

A 64-bit timebase counts cycles from reset, starting at 0. An epoch is 1,024
cycles and starts where ``timebase[9:0]`` is zero. The epoch cycle is
``timebase[9:0]``. Every per-epoch result below is produced at a fixed epoch
cycle or earlier.

.. list-table:: Epoch schedule
   :header-rows: 1

   * - Epoch cycle
     - Event
   * - 0
     - Boundary. Epoch-boundary commits apply. Operating-point snapshot. Epoch strobe enters the throttle tree
   * - 3
     - ``o_core_epoch`` high at every core
   * - 16 to 271
     - Telemetry beats at the core ports (core ``c``, beat ``b`` at ``16 + 4c + b``)
   * - 22 to 277
     - Beats leave the telemetry tree into the estimator
   * - by 300
     - Epoch power of the previous epoch ready
   * - by 330
     - Window averages updated
   * - by 400
     - Capping controller done, grant ready
   * - by 700
     - Allocator done, DVFS targets updated
   * - 1023
     - The epoch chain is idle

Windows and commits
-------------------

The fast window is the epoch itself. The short and long windows each have a
length in epochs. Their boundaries are 64-bit cycle numbers. The first
boundary of a window is its reset length times 1,024. At each boundary ``T``
the next one is set to ``T`` plus 1,024 times the length in force after
``T`` (including a length that a commit brings into force at ``T``), and a
boundary is the cycle in which the timebase equals it. A boundary therefore
never drifts.

Settings fall into four classes.

.. list-table::
   :header-rows: 1

   * - Class
     - Takes effect
   * - Direct (droop, current and thermal limiter, DVFS control, interrupt enable)
     - From the cycle after the write completes
   * - Epoch group (fast limit, capping gains and clamps, estimator and allocator tables)
     - At the first epoch boundary strictly after the completing ``LIM_COMMIT`` write
   * - Short group (short limit, shift, length)
     - At the first short-window boundary strictly after the completing ``LIM_COMMIT`` write
   * - Long group (long limit, shift, length)
     - At the first long-window boundary strictly after the completing ``LIM_COMMIT`` write

A write to a shadowed register changes only its shadow copy. Writing 1 to
``LIM_COMMIT`` bit 0 marks all three groups pending. At each group's next
boundary its shadow copies are loaded into the active copies and its pending
bit clears. While a group is pending, a write to any of its shadow registers
is refused with ``PSLVERR`` and changes nothing, so the set that applies is
exactly the set committed. A commit whose write completes in a boundary
cycle applies at the following boundary of that window. A commit while a
group is already pending keeps it pending and has no other effect. A window
length of zero is refused with ``PSLVERR``.
