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
domain, so a reset always resets the whole block.

The reset is synchronous. Every output other than the APB response and the
regulator and PLL codes is driven by a flop that loads its reset value at the
first rising edge of ``i_clk`` at which ``i_rst_n`` is low (the first reset
edge). Such an output shows its reset value in every later reset cycle and in
cycle 0. In the first reset cycle, which ends with the first reset edge, it
shows what normal operation loaded at the edge before (a throttle landing or
an epoch strobe due in that cycle appears), and at power-up that value is
undefined. ``o_vreg_code`` and ``o_pll_code`` are driven by flops without
reset. They keep their value through a reset and change only when their
handshake engine starts a request, so after power-up they are undefined until
that first start (see DVFS sequencer). ``o_pready``,
``o_pslverr`` and ``o_prdata`` are gated by ``i_rst_n`` without a flop and
are 0 in every cycle in which ``i_rst_n`` is low, the first one included,
even when the master drives a read access phase. Every input valid is
ignored while ``i_rst_n`` is low. Cycle 0 is the first cycle in which
``i_rst_n`` is high, and the timebase reads 0 in it. Cycle ``t`` is the cycle
``t`` cycles after cycle 0, and the first cycle after reset always means
cycle 0.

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
     - 1, 1, 1, 14, 32, 4, 3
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
   * - ``i_issue_rate``
     - in
     - 64 x 4
     - Issue rate per core, 0 to 15, sampled every cycle (see Early droop warning)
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
``timebase[9:0]``. Every per-epoch result below is produced at the epoch
cycle shown, in every epoch after the first.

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
   * - 292
     - Epoch power of the previous epoch ready
   * - 293
     - Window averages updated, capping controller starts
   * - 325
     - Capping controller done, grant ready, allocator starts
   * - 645
     - Allocator done, targets and floor sum ready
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

A window length and every other setting take effect according to their
commit class (see Commit classes).

Timebase and window boundaries
------------------------------

The timebase unit (``lat_timebase``) counts controller cycles and marks the
epoch and window boundaries that every other unit and the commit logic
follow. All of its outputs come from flops or from an equality compare of
flops, and none depends on an APB access.

.. list-table:: Timebase outputs
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_timebase``
     - 64
     - Cycle count, 0 in every reset cycle after the first reset edge and in
       cycle 0, then one higher every cycle
   * - ``o_epoch_cycle``
     - 10
     - ``o_timebase[9:0]``
   * - ``o_epoch_start``
     - 1
     - ``o_epoch_cycle == 0``
   * - ``o_short_boundary``, ``o_long_boundary``
     - 1
     - ``o_timebase == o_short_next`` (and likewise for the long window)
   * - ``o_short_last``, ``o_long_last``
     - 64
     - Cycle of the last boundary of the window, 0 before the first
   * - ``o_short_next``, ``o_long_next``
     - 64
     - Cycle of the next boundary of the window

The timebase never wraps in practice (2^64 cycles). Note that
``o_epoch_start`` is high during reset, because the timebase reads 0 there.
Every other unit is held in reset at the same time, so this has no effect.

Window boundaries
~~~~~~~~~~~~~~~~~

Each window keeps the cycle numbers of its last and next boundary. After
reset the last boundary is 0 and the next is the reset length times 1,024
(4,096 for the short window and 16,384 for the long window). A boundary is
the cycle ``T`` in which the timebase equals the next boundary. The steps
that follow a short-window boundary at ``T`` are below, and the long window
works the same way.

.. list-table:: Boundary update
   :header-rows: 1

   * - Cycle
     - Step
   * - ``T``
     - ``o_short_boundary`` high. The register block loads a committed short
       group at the end of this cycle
   * - ``T + 1``
     - ``o_short_last`` reads ``T``. The length in force (``win_cfg.short_len``
       as the register block drives it in this cycle) is read
   * - ``T + 3``
     - ``o_short_next`` reads ``T + 1024 * length``

In cycles ``T + 1`` and ``T + 2`` ``o_short_next`` still reads ``T``. The
length is at least 1, so the next boundary is at least 1,024 cycles away and
the update is always done before it. The arithmetic is exact 64-bit, so the
boundaries never drift. A length committed at ``T`` is the one read at
``T + 1``, so the window that starts at ``T`` already has the new length.

The ``WIN_*`` registers read these values live, so a read whose setup phase
is ``T + 1`` or ``T + 2`` returns ``T`` for both the last and the next
boundary.

Synchronizer
~~~~~~~~~~~~

``i_vreg_ack`` and ``i_pll_ack`` pass a two-flop synchronizer
(``lat_sync``) that resets to 0. A level on the port at cycle ``t`` is seen
by the DVFS sequencer from cycle ``t + 2``.

Droop front end and response sequencer
--------------------------------------

The droop path turns the 16 detector codes on ``i_drp_code`` into one
throttle level per throttle group. It is a fixed pipeline with no stall and
no arbitration. The front end (``lat_droop_fe``) samples every code in every
cycle, keeps the armed or tripped state of each cluster and grades the depth
of each droop. The sequencer (``lat_droop_seq``) keeps one level per group,
raises it on droop and rail-current trips, holds it while a source holds and
ramps it down one level per dwell afterwards. Its level feeds the throttle
distribution tree, three stages from the core ports.

In this section cycle ``t`` is counted from cycle 0, and the sample of cycle
``t`` is the code on ``i_drp_code`` in that cycle. A sample is taken at the
end of every cycle in which ``i_rst_n`` is high. The first sample after reset
is the code of cycle 0.

.. list-table:: Droop pipeline
   :header-rows: 1

   * - Register
     - Cycle visible
     - Contents
   * - R1
     - ``t+1``
     - Code of sample ``t`` and its compare results against the settings in force at ``t``
   * - R2
     - ``t+2``
     - Front-end outputs for sample ``t`` (``o_cross``, ``o_tripped``, ``o_severity``, ``o_evt_code``, ``o_evt_time``)
   * - R3
     - ``t+3``
     - Sequencer output ``o_level``
   * - Tree stages 1 to 3
     - ``t+4`` to ``t+6``
     - Throttle distribution tree, ``o_core_thr_level`` at ``t+6``

A crossing in sample ``t`` that raises the level of a group therefore
changes ``o_core_thr_level`` of every core of that group in cycle ``t+6``,
and ``o_core_thr_update`` of those cores is high in that cycle. A
rail-current trip in cycle ``s`` changes them in cycle ``s+4``.

``DRP_TRIPPED`` reads ``o_tripped`` of R2 and ``DRP_GROUP_LEVEL`` reads
``o_level`` of R3, both live. A read whose setup phase is cycle ``t+2`` is
the first to show the tripped state after sample ``t``, and a read whose
setup phase is cycle ``t+3`` is the first to show a level change caused by
sample ``t`` (cycle ``s+1`` for a rail-current trip in cycle ``s``). A read
one cycle earlier returns the previous value.

Settings
~~~~~~~~

Every droop setting (``drp_cfg_t``) in force in cycle ``t`` applies to the
sample of cycle ``t``. A register write takes effect from the cycle after it
completes, so a write that completes in cycle ``t-1`` applies to sample
``t`` and later samples, and never to a sample already in the pipeline. A
write therefore never changes the latency or hides a crossing. The
front-end compares are made on the sample in its own cycle, and the scope
that applies to the front-end outputs of sample ``t`` is delayed inside the
sequencer by two cycles to stay with them. The release dwell and the
current-trip level are the exceptions, and apply in the cycle the sequencer
uses them (see below).

.. list-table:: Droop settings
   :header-rows: 1

   * - Field
     - Register
     - Width
     - Use
   * - ``trip[k]``
     - ``DRP_THRESH(k)`` [5:0]
     - 6
     - Trip code of cluster ``k``
   * - ``rearm[k]``
     - ``DRP_THRESH(k)`` [13:8]
     - 6
     - Programmed re-arm code of cluster ``k``
   * - ``filter_en``
     - ``DRP_FILTER`` [0]
     - 1
     - Two-of-three sample filter on the crossing
   * - ``sev_depth[j]``, ``j`` = 2 to 7
     - ``DRP_SEV_DEPTH(j-2)`` [5:0]
     - 6
     - Depth below the trip code at which severity ``j`` starts
   * - ``scope_group``
     - ``DRP_SCOPE`` [0]
     - 1
     - 0: every cluster affects every group. 1: cluster ``k`` affects group ``k/4`` only
   * - ``release_dwell``
     - ``DRP_RELEASE_DWELL`` [15:0]
     - 16
     - Cycles held at each level on the release ramp, 0 is taken as 1

Front end
~~~~~~~~~

.. list-table:: Front-end ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_drp_code``
     - in
     - 16 x 6
     - Detector code per cluster, sampled every cycle
   * - ``i_cfg``
     - in
     - ``drp_cfg_t``
     - Droop settings in force in this cycle
   * - ``i_timebase``
     - in
     - 64
     - Timebase of this cycle
   * - ``o_cross``
     - out
     - 16
     - Crossing of sample ``t``, high for one cycle in cycle ``t+2``
   * - ``o_tripped``
     - out
     - 16
     - Tripped state after sample ``t``, in cycle ``t+2``
   * - ``o_severity``
     - out
     - 16 x 3
     - Severity of sample ``t`` while tripped, 0 when not tripped, in cycle ``t+2``
   * - ``o_evt_code``
     - out
     - 16 x 6
     - Code of sample ``t`` in cycle ``t+2``, the detector code of a crossing when ``o_cross`` is high
   * - ``o_evt_time``
     - out
     - 64
     - Timebase of cycle ``t`` in cycle ``t+2``, the crossing cycle of every cluster whose ``o_cross`` is high

For cluster ``k`` and sample ``t`` with code ``c``, trip code ``T`` and
re-arm code ``A`` in force at ``t``, the front end computes the following.

``below(t)``
   ``c <= T``. A code at or below the trip code is below.

``rearm(t)``
   ``c > T`` and ``c >= A``. This is the code reaching the effective re-arm
   code, the larger of ``A`` and ``T+1``. A re-arm code at or below the trip
   code therefore acts as ``T+1``, so a cluster can never trip and re-arm on
   the same code. With ``T`` = 63 no code re-arms, and a tripped cluster stays
   tripped until you lower its trip code.

``depth(t)``
   ``T - c`` when ``below(t)``, else 0 (6 bits, never negative).

``level(t)``
   The largest ``j`` in 2 to 7 with ``depth(t) >= sev_depth[j]``, or 1 when
   there is none. The table need not be monotonic. Note that a
   ``sev_depth[j]`` of 0 matches every depth.

``cross(t)``
   ``armed(t)`` and ``below(t)``, and when ``filter_en`` is set in cycle ``t``
   also ``below(t-1)`` or ``below(t-2)``. ``armed(t)`` is ``tripped(t-1)``
   being 0. With the filter on, the crossing is the sample that completes two
   of the last three below samples. Each ``below`` bit in the history was
   computed with the trip code in force at its own sample.

``tripped(t)``
   1 when ``cross(t)``. 0 when ``tripped(t-1)`` and ``rearm(t)``. Otherwise
   ``tripped(t-1)``.

The re-arm takes a single sample and is never filtered, also with
``filter_en`` set. The below history runs in every sample whatever the
state, so it is not cleared by a trip or a re-arm. At reset ``tripped`` is 0
(armed) and the history holds two samples that are not below, so with the
filter on the first crossing after reset needs two below samples.

The outputs in cycle ``t+2`` are ``o_cross = cross(t)``,
``o_tripped = tripped(t)``, ``o_severity = tripped(t) ? level(t) : 0``,
``o_evt_code = c`` and ``o_evt_time`` = timebase of cycle ``t``. The
severity is recomputed in every sample while the cluster is tripped, not
only at the crossing, so it follows a droop that deepens or recovers. Every
output is 0 in the first two cycles after reset.

Sequencer
~~~~~~~~~

.. list-table:: Sequencer ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_drp_cfg``
     - in
     - ``drp_cfg_t``
     - Droop settings in force in this cycle (``scope_group`` and ``release_dwell`` are used)
   * - ``i_ct_cfg``
     - in
     - ``ct_cfg_t``
     - Limiter settings in force in this cycle (``cur_level`` is used)
   * - ``i_cross``, ``i_tripped``, ``i_severity``
     - in
     - 16, 16, 16 x 3
     - Front-end outputs
   * - ``i_cur_trip``
     - in
     - 4
     - Rail-current trip of rail ``g``, a pulse in the sample cycle
   * - ``i_cur_hold``
     - in
     - 4
     - Rail ``g`` holds its throttle
   * - ``o_level``
     - out
     - 4 x 3
     - Throttle level of group ``g``, registered, reset 0

Each group ``g`` has its own channel with a 3-bit level ``L`` (0 to 7) and a
16-bit dwell counter ``n``, both reset to 0. In cycle ``u`` the channel sees
the front-end outputs of sample ``u-2`` and the current trip and hold of
rail ``g`` in cycle ``u``. Cluster ``k`` is in scope for group ``g`` when the
``scope_group`` in force at sample ``u-2`` is 0, or when it is 1 and
``k/4 = g``. The delayed scope resets to 0. The channel then forms:

* trip: an in-scope ``i_cross[k]``, or ``i_cur_trip[g]``.
* escalation: an in-scope tripped cluster whose ``i_severity[k]`` is greater
  than ``L``.
* hold: an in-scope ``i_tripped[k]``, or ``i_cur_hold[g]``.
* target: the maximum of ``L``, ``i_severity[k]`` of every in-scope tripped
  cluster, and ``cur_level`` when ``i_cur_trip[g]`` is high.

and updates in the first matching row of the following table. ``o_level``
in cycle ``u+1`` is the new ``L``.

.. list-table:: Channel update in cycle ``u``
   :header-rows: 1

   * - Condition
     - New ``L``
     - New ``n``
   * - trip or escalation
     - target
     - 0
   * - hold, or ``L`` = 0
     - ``L``
     - 0
   * - ``n + 1 >= D``
     - ``L - 1``
     - 0
   * - otherwise
     - ``L``
     - ``n + 1``

Here ``D`` is ``release_dwell`` in force in cycle ``u``, with 0 taken as 1.

A cycle with no trip, no escalation and no hold while ``L`` is above 0 is a
release cycle, and the first such cycle after a hold is the first dwell
cycle. With ``D`` constant and nothing holding, the first step down is seen
at ``o_level`` in cycle ``r+D`` when ``r`` is the first dwell cycle, and
every later step ``D`` cycles after the one before, so each level of the
ramp is held for exactly ``D`` cycles. The level never falls by more than
one in a cycle, and never falls in a cycle that holds.

A trip during the ramp takes the level to the target at once, restarts the
dwell and, since a crossing leaves its cluster tripped and a current trip
sets the rail's hold, returns the channel to hold. A trip or escalation whose
target equals ``L`` still restarts the dwell but changes no port. A hold
that appears during the ramp without a trip (for example after a write of
``scope_group`` that brings an already tripped cluster into scope) stops the
ramp and restarts the dwell without changing the level.

The dwell counter is compared with ``D`` in every cycle. A write of
``release_dwell`` during the ramp therefore applies from the cycle after the
write completes. If the new ``D`` is at most ``n + 1`` the level steps down
in that cycle, and otherwise the current level is held until ``n + 1``
reaches the new ``D``. In every case a step down happens only after the
level has been held at ``o_level`` for at least the ``D`` in force in the
cycle of the step.

A reset clears every level and dwell counter at once, without a ramp, and
``o_level`` is 0 from the first cycle after reset. Because the front-end
outputs are 0 in the first two cycles after reset, the earliest sample that
can raise a level is the sample of cycle 0, which reaches ``o_level`` in
cycle 3.

The early droop warning adds a floor to this table (see Early droop
warning). With no warning flag high the table above holds as it stands.

A current trip uses ``cur_level`` in force in its sample cycle, since the
trip is formed combinationally from the sample port. A current trip with
``cur_level`` 0 raises nothing. A crossing always raises the level to at
least 1, because a tripped cluster has a severity of at least 1.

Early droop warning
-------------------

A rise in the cores' issue rate draws a current step, and the supply droops
a few tens of cycles later. The warning unit (``lat_droop_warn``) watches
the issue rate of every cluster and, when it rises fast, raises the
throttle level of the groups in its scope to a low floor before the droop
detectors cross. It is a third kind of source of the sequencer's group
channels, beside droop trips and rail-current trips. The droop path is not
changed: a droop crossing still reaches the core ports six cycles after its
sample.

In this section the sample of cycle ``t`` is the value on ``i_issue_rate``
and ``i_core_pg`` in that cycle. A sample is taken at the end of every cycle
in which ``i_rst_n`` is high.

.. list-table:: Warning pipeline
   :header-rows: 1

   * - Register
     - Cycle visible
     - Contents
   * - W1
     - ``t+1``
     - Cluster rates of sample ``t``
   * - W2
     - ``t+2``
     - Fast and slow average of each cluster, through sample ``t``
   * - W3
     - ``t+3``
     - Warning flag ``o_warn`` and hold count of each cluster after sample
       ``t``, blanking count of each group
   * - Sequencer R3
     - ``t+4``
     - ``o_level`` of the sequencer, shared with the droop path
   * - Tree stages 1 to 3
     - ``t+5`` to ``t+7``
     - Throttle distribution tree, ``o_core_thr_level`` at ``t+7``
   * - W4
     - ``t+4``
     - Statistics events of sample ``t`` (trip, hit, unwarned crossing)
   * - Counters
     - ``t+5``
     - ``WARN_COUNT``, ``WARN_HIT``, ``DRP_UNWARNED`` and
       ``IRQ_STATUS.WARN_TRIP`` in the register block

A warning trip of sample ``t`` that raises the level of a group therefore
changes ``o_core_thr_level`` of every core of that group in cycle ``t+7``,
all such cores in the same cycle, and ``o_core_thr_update`` of those cores
is high in that cycle.

Ports
~~~~~

.. list-table:: Warning unit ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``warn_cfg_t``
     - Warning settings in force in this cycle
   * - ``i_issue_rate``
     - in
     - 64 x 4
     - Issue rate per core, the top-level port
   * - ``i_core_pg``
     - in
     - 64
     - Core power-gated, the top-level port
   * - ``i_cross``
     - in
     - 16
     - Droop crossing of the front end, sample ``t`` in cycle ``t+2``
   * - ``i_grp_level``
     - in
     - 4 x 3
     - ``o_level`` of the sequencer
   * - ``o_warn``
     - out
     - 16
     - Warning flag per cluster (W3), sample ``t`` in cycle ``t+3``
   * - ``o_fast``, ``o_slow``
     - out
     - 16 x 14, 16 x 14
     - Averages per cluster (W2), through sample ``t`` in cycle ``t+2``
   * - ``o_trip_evt``, ``o_hit_evt``, ``o_unwarned_evt``
     - out
     - 16, 16, 16
     - Statistics pulses per cluster (W4), sample ``t`` in cycle ``t+4``

The sequencer gains the inputs ``i_warn`` (16, the unit's ``o_warn``) and
``i_warn_cfg`` (``warn_cfg_t``, of which ``scope_group`` and ``level`` are
used). The register block drives ``warn_cfg_t``, reads ``o_warn`` for
``WARN_TRIPPED`` and ``o_fast`` and ``o_slow`` for ``WARN_AVG``, and counts
the three pulses.

Settings
~~~~~~~~

Every warning setting (``warn_cfg_t``) takes effect from the cycle after
the write that completes it, like the droop settings, and has no shadow
copy. Each is used in the cycle named below, with the value in force in
that cycle. A setting is never carried along the pipeline with its sample.

.. list-table:: Warning settings
   :header-rows: 1

   * - Field
     - Register
     - Width
     - Use
   * - ``enable``
     - ``WARN_CTRL`` [0]
     - 1
     - Warnings on. 0 releases every flag and stops every trip
   * - ``scope_group``
     - ``WARN_SCOPE`` [0]
     - 1
     - 0: a warning of any cluster reaches every group. 1: cluster ``k``
       reaches group ``k/4`` only. Used by the sequencer
   * - ``level``
     - ``WARN_LEVEL`` [2:0]
     - 3
     - Floor level of a warning, 1 to 7. 0 makes warnings count, set the
       interrupt bit and throttle nothing. Used by the sequencer
   * - ``fast_shift``
     - ``WARN_SHIFT`` [1:0]
     - 2
     - Shift of the fast average, 0 to 3, used at the update
   * - ``slow_shift``
     - ``WARN_SHIFT`` [6:4]
     - 3
     - Shift of the slow average, used at the update as
       ``max(slow_shift, fast_shift + 1)``
   * - ``hold``
     - ``WARN_HOLD`` [11:0]
     - 12
     - Hold count loaded at a trip
   * - ``blank``
     - ``WARN_BLANK`` [11:0]
     - 12
     - Blanking count loaded at a level decrease
   * - ``window``
     - ``WARN_WINDOW`` [11:0]
     - 12
     - Window count loaded at a trip, for the statistics
   * - ``rise[k]``
     - ``WARN_THRESH(k)`` [5:0]
     - 6
     - Rise code of cluster ``k``. 0 turns the cluster's warning off
   * - ``rearm[k]``
     - ``WARN_THRESH(k)`` [13:8]
     - 6
     - Programmed re-arm code of cluster ``k``

Cluster rate
~~~~~~~~~~~~

Each core drives a 4-bit issue rate, 0 to 15. For cluster ``k`` the rate of
sample ``t`` is

.. code-block:: text

   r_k(t) = sum over c = 4k .. 4k+3 of (i_core_pg[c] ? 0 : i_issue_rate[c])

a value of 0 to 60 held in W1 (6 bits). A gated core counts as 0 whatever
its issue rate, so a core that wakes shows as a rise. W1 resets to 0 and
holds a valid flag, low after reset and high from cycle 1, which marks the
first rate.

Averages
~~~~~~~~

Each cluster keeps a fast average ``F`` and a slow average ``S``, each a
14-bit unsigned value with 8 fractional bits (a rate of ``r`` is ``256 r``).
Both reset to 0. In cycle ``u`` the unit updates both from the W1 rate
``r`` (the rate of sample ``u-1``):

* In the first cycle in which W1 holds a valid rate (cycle 1 after reset)
  both averages load ``256 r``. The averages in W2 in cycle 2 are therefore
  both ``256 r_k(0)``, so a reset in mid-traffic leaves no rise. Both
  averages read 0 in cycles 0 and 1.
* In every later cycle, with ``s`` the shift in force in cycle ``u``
  (``fast_shift`` for ``F``, ``max(slow_shift, fast_shift + 1)`` for ``S``):

  .. code-block:: text

     A_next = A - (A >> s) + (r << (8 - s))

  where ``>>`` is a logical shift (the floor of ``A / 2^s``) and
  ``r << (8 - s)`` is exact, since ``s`` is at most 7.

Each average stays in 0 to 15360 (``256 * 60``): the value ``A - (A >> s)``
never falls as ``A`` rises, and ``A = 15360`` with ``r = 60`` gives 15360
again. A fast shift of 0 makes ``F`` the latest rate. A shift written while
the unit runs applies from the next update and leaves both averages as they
are. The averages run whether warnings are enabled or not, so an enable
starts from settled values.

The rise of cluster ``k`` in cycle ``u`` is the whole part of ``F - S`` from
W2, ``floor((F - S) / 256)``, which is negative when the rate falls. The
compares below are made on ``D = F - S`` as a signed 15-bit value:
``rise >= R`` is ``D >= 256 R`` and ``rise < A`` is ``D < 256 A``.

Trip, hold and re-arm
~~~~~~~~~~~~~~~~~~~~~

Each cluster has a warning flag ``w`` (the unit's ``o_warn[k]``, W3) and a
12-bit hold count ``h``, both reset to 0 (armed). Each group ``g`` has a
12-bit blanking count ``b``, reset to 0. In cycle ``u`` the unit decides
for sample ``u-2`` with ``D`` from W2, ``R = rise[k]`` and the settings in
force in cycle ``u``, and W3 shows the result in cycle ``u+1``:

.. list-table:: Warning flag update of cluster ``k`` in cycle ``u``
   :header-rows: 1

   * - Condition (first match)
     - New ``w``
     - New ``h``
   * - ``enable`` is 0, or ``R`` is 0
     - 0
     - 0
   * - ``w`` is 0, ``b`` of group ``k/4`` is 0 and ``D >= 256 R`` (trip)
     - 1
     - ``hold``
   * - ``w`` is 0
     - 0
     - 0
   * - ``h`` is 0 and ``D < 256 A``, with ``A = max(1, min(rearm[k], R))``
       (re-arm)
     - 0
     - 0
   * - ``h`` is not 0
     - 1
     - ``h - 1``
   * - otherwise
     - 1
     - 0

A flag is therefore high for at least ``hold + 1`` cycles after its trip.
The effective re-arm code is at least 1 and at most the rise code, so a
cluster can never trip and re-arm on one rise, and under a constant rate
``D`` falls below 256 (the truncation of the shifts can leave it up to 7
above 0), so every flag re-arms in a bounded time once its hold has run
out, even at a saturated rate. Clearing ``enable`` or writing a
rise code of 0 drops the flag in the cycle after the setting is in force,
whatever its hold count, and no trip is possible while either holds.

Blanking
~~~~~~~~

The rate is the issued rate, so every step down of a group's throttle level
raises its cores' rates. Trips of the four clusters of a group are blanked
after every level decrease of that group. In cycle ``u`` the unit compares
the sequencer's ``o_level`` of group ``g`` with its value in cycle ``u-1``:

.. code-block:: text

   b_next = (level(u) < level(u-1)) ? blank : (b != 0 ? b - 1 : 0)

with ``blank`` in force in cycle ``u``. A decrease seen in cycle ``u`` thus
blanks the trip decisions of cycles ``u+1`` to ``u+blank``, and a decision
in cycle ``u`` itself is not blanked. A decrease while a count runs loads
the count again. The averages keep running while blanked, and blanking
neither drops a flag nor stops a re-arm. A decrease in the cycle after
reset cannot happen, since the level is 0, and ``level(u-1)`` is taken as 0
in cycle 0. ``blank`` of 0 turns blanking off. The reset value, 256 cycles,
is twice the time in which the slow average at its reset shift settles to
within one rate unit of a full-scale step (129 cycles). At a slow shift of
6 or 7 the slow average takes about 250 or 500 cycles to settle, so
``blank`` must be raised with it to keep blanking a release step.

Sequencer floor
~~~~~~~~~~~~~~~

The sequencer takes the W3 flags as a floor. In cycle ``u`` the channel of
group ``g`` sees the flags of sample ``u-3``. Cluster ``k`` is in warning
scope for group ``g`` when ``scope_group`` in force in cycle ``u`` is 0, or
when it is 1 and ``k/4 = g``. The floor ``W`` of the channel is ``level``
in force in cycle ``u`` when any in-scope flag is high, and 0 otherwise.
The channel update table of the sequencer becomes:

.. list-table:: Channel update in cycle ``u`` with the warning floor
   :header-rows: 1

   * - Condition (first match)
     - New ``L``
     - New ``n``
   * - trip or escalation
     - ``max(target, W)``
     - 0
   * - ``W > L`` (warning raise)
     - ``W``
     - 0
   * - hold, or ``L <= W``
     - ``L``
     - 0
   * - ``n + 1 >= D``
     - ``L - 1``
     - 0
   * - otherwise
     - ``L``
     - ``n + 1``

With every flag low ``W`` is 0 and the table is the one of the sequencer
section (``L <= 0`` is ``L = 0``). It follows that:

* A trip raises a channel below the warning level to it, four cycles after
  the sample at ``o_level`` and seven at the core ports.
* While an in-scope flag is high the channel never releases below ``W``. A
  channel at ``W`` holds there with its dwell counter at 0, and its first
  dwell cycle is the first cycle with every in-scope flag low.
* A channel above ``W``, raised by a droop or a current trip, releases
  through the dwell ramp as if no warning held, down to ``W``. A warning
  never restarts the dwell of a channel above its level.
* A droop during a warning escalates at once. A droop crossing in sample
  ``t`` still reaches the ports in cycle ``t+6``, and the release ramp rule
  (one level per dwell) holds for every decrease.
* A write of ``WARN_LEVEL`` or ``WARN_SCOPE`` while a flag is high applies
  from the cycle after the write completes: a higher floor raises the
  channel, and a lower one lets it ramp down from the next dwell.

Statistics
~~~~~~~~~~

For tuning, each cluster counts in 16-bit saturating counters its trips
(``WARN_COUNT``), the droop crossings that followed a trip of the cluster
within ``window`` cycles (``WARN_HIT``), and the crossings with no trip of
the cluster in the ``window`` cycles before (``DRP_UNWARNED``). Both kinds
of event are taken per sample: the trip of sample ``t`` (decided in cycle
``t+2``) and the droop crossing of sample ``t`` (``o_cross`` of the front
end, cycle ``t+2``) are both events of sample ``t``. The unit delays the
crossing by one cycle so that both reach its statistics stage in cycle
``t+3``.

Each cluster has a 12-bit window count ``c`` and a credit flag ``p``, both
reset to 0. For sample ``t``, with ``T`` the trip of sample ``t``, ``X`` its
crossing and ``window`` in force in cycle ``t+3``:

.. code-block:: text

   warned   = (c != 0)
   hit      = X and warned and p
   unwarned = X and not warned
   c_next   = T ? window : (c != 0 ? c - 1 : 0)
   p_next   = T ? 1 : (hit ? 0 : p)

A crossing ``j`` samples after the latest trip (``j`` at least 1) is
therefore warned when ``j <= window``, and the first warned crossing after a
trip is its hit. Each trip earns at most one hit, and a later trip takes
the credit of an earlier one: trips at samples 0 and 40 and a crossing at
sample 60 with a window of 100 give ``WARN_COUNT`` 2 and ``WARN_HIT`` 1. A
crossing in the same sample as a trip was not warned by it: it counts as
unwarned unless an earlier trip warns it, and the new trip keeps its credit
for a later crossing. A window of 0 makes every crossing unwarned.

``T``, ``hit`` and ``unwarned`` leave the unit as one-cycle pulses in cycle
``t+4`` (W4). The register block adds each pulse to its cluster's counter at
the end of that cycle, so a read whose setup phase is cycle ``t+5`` is the
first to show it. A counter stops at 0xFFFF. A write of any value to a
counter (WC) clears it at the end of its access-phase cycle. A pulse in that
same cycle is counted after the clear, so the counter reads 1 afterwards,
and 0 when no pulse came. A trip pulse also sets ``IRQ_STATUS.WARN_TRIP``
(bit 11) at the end of cycle ``t+4``.

Reset
~~~~~

A reset clears the rates, averages, flags, hold, blanking and window counts,
credit flags, statistics pulses and counters at once, like the rest of the
block. The averages load the rate of sample 0 in cycle 1, so the earliest
sample that can trip is sample 1, whose flag is in W3 in cycle 4. A reset
in mid-warning drops the floor with the level: ``o_level`` is 0 from cycle
0 on.

Outcomes in one cycle
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - A write of a warning setting completes in cycle ``u``, a trip,
       re-arm, update or floor decision is made in ``u``
     - The decision uses the old value. The new one is used from ``u+1``
   * - ``WARN_HOLD``, ``WARN_BLANK`` or ``WARN_WINDOW`` written while its
       count runs
     - The running count is not changed. The new value loads at the next
       trip or decrease
   * - ``WARN_THRESH(k)`` rise code written to 0, or ``WARN_CTRL.ENABLE`` to
       0, while the flag is high
     - The flag is low from the second cycle after the write's access phase
       (in force in the cycle after, dropped at its end)
   * - A trip decision and a level decrease of the cluster's group in cycle
       ``u``
     - The decision is not blanked, and the count loads for ``u+1`` on
   * - Blanking ends: ``b`` is 1 in cycle ``u``
     - Cycle ``u`` is blanked, ``u+1`` is not
   * - A warning trip and a droop crossing of one cluster in one sample
     - Both count. The crossing is unwarned unless an earlier trip warns it,
       and the new trip keeps its credit
   * - A warning raise and a droop trip or escalation of one channel in one
       cycle
     - The channel takes the larger of the two levels and restarts its dwell
   * - A counter clear and a statistics pulse of the same counter
     - The counter reads 1
   * - A counter clear and ``IRQ_STATUS`` clear of ``WARN_TRIP`` in one
       transfer
     - Impossible, they are different registers. Each is cleared apart
   * - A reset cycle and any of the above
     - The reset wins: every count, flag and counter is 0 after it

Voltage-guardband adaptation
----------------------------

A droop that the throttle cannot stop in time is paid for with a voltage
guardband, a margin that the regulators carry above the voltage that the
frequency needs. The guardband unit (``lat_guardband``) counts the droops
of every cluster over a period of epochs and keeps a guardband level of 0
to 3 per cluster. It raises a level at once when the droops are frequent or
deep and lowers it one step at a time after calm periods. The DVFS
sequencer adds the level's voltage to every code it requests, and the
estimator and the allocator price each domain at its level, as their own
sections state. No top-level port is added, and the droop and warning
paths are not changed.

The guardband is added on top of the VF table and is never subtracted from
it. With the adaptation in use, you write the table with the lowest voltage
at which each frequency is safe, and the guardband raises every request
above it. The acknowledged voltage of a domain is then never below the
table voltage of its acknowledged P-state, so the DVFS safe bounds, which
are kept in P-state index space, and the frequency rule hold as before.

A level is ``GB_STEP`` voltage codes, so a domain at P-state index ``v`` and
level ``L`` requests

.. code-block:: text

   code = min(255, vf[v].vcode + L * GB_STEP)

The level of a voltage domain is the largest level of its clusters: rail
``d`` takes the largest of clusters ``4d`` to ``4d+3``, and core ``c`` of the
ivr build takes the level of cluster ``c/4``.

After reset every level is 0 and ``GB_STEP`` is 0, so the block behaves
exactly as it did without the adaptation until you program it.
``GB_MAX`` with ``GB_CTRL.ENABLE`` at 0 gives a fixed guardband.

Ports
~~~~~

.. list-table:: Guardband unit ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``gb_cfg_t``
     - Guardband settings as written, used at the boundaries as stated below
   * - ``i_epoch_start``
     - in
     - 1
     - High in epoch cycle 0, the boundary
   * - ``i_cross``, ``i_tripped``, ``i_severity``
     - in
     - 16, 16, 16 x 3
     - ``o_cross``, ``o_tripped`` and ``o_severity`` of the droop front end
   * - ``o_level``
     - out
     - 16 x 2
     - Level of each cluster
   * - ``o_dom_level``
     - out
     - ``NV`` x 2
     - Level of each voltage domain, the largest of its clusters' levels
   * - ``o_count``, ``o_calm``, ``o_severe``
     - out
     - 16 x 8, 16 x 4, 16
     - Crossing count, calm count and severe flag of each cluster
   * - ``o_period_left``
     - out
     - 9
     - Period down-counter
   * - ``o_raise_evt``, ``o_lower_evt``
     - out
     - 16, 16
     - One-cycle pulses of a raise and of a lowering of each cluster
   * - ``o_max_evt``
     - out
     - 1
     - One-cycle pulse of a raise requested at ``GB_MAX`` by any cluster

Every output is a register. The DVFS sequencer and the allocator take
``o_dom_level``, and the register block reads every output.

Settings
~~~~~~~~

The settings are direct registers with no shadow copy, in the DVFS lock
group. The unit keeps its own copy of every setting, loaded in every
boundary cycle from the value written. A boundary cycle uses the settings
as they stand in that cycle, and every other cycle uses the copy loaded at
the last boundary. A write therefore takes effect at the next boundary: a
write whose access phase is the cycle before a boundary is used at that
boundary, and one whose access phase is the boundary cycle itself is used
from the boundary after it. Before the first boundary after reset the copy
holds the reset values.

.. list-table:: Guardband settings
   :header-rows: 1

   * - Field
     - Register
     - Width
     - Reset
     - Use
   * - ``enable``
     - ``GB_CTRL`` [0]
     - 1
     - 0
     - Adaptation on. While it is 0 every level is ``GB_MAX``
   * - ``period``
     - ``GB_PERIOD`` [7:0]
     - 8
     - 16
     - Period in epochs, 1 to 255, and 0 for 256
   * - ``high``
     - ``GB_HIGH`` [7:0]
     - 8
     - 4
     - A count at or above it raises the level by one. 0 raises at every
       boundary
   * - ``low``
     - ``GB_LOW`` [7:0]
     - 8
     - 0
     - A period whose count is at or below it is calm
   * - ``calm``
     - ``GB_CALM`` [3:0]
     - 4
     - 4
     - Calm periods in a row that lower the level by one. 0 acts as 1
   * - ``severe``
     - ``GB_SEVERE`` [2:0]
     - 3
     - 0
     - Severity at or above which a tripped cycle sets the severe flag. 0
       turns the severe rule off
   * - ``min_level``
     - ``GB_MIN`` [1:0]
     - 2
     - 0
     - Lowest level. The smaller of ``GB_MIN`` and ``GB_MAX`` applies
   * - ``max_level``
     - ``GB_MAX`` [1:0]
     - 2
     - 0
     - Highest level, and the level of every cluster while ``enable`` is 0

``GB_STEP`` (5 bits, reset 0) is not a unit setting. The DVFS sequencer
reads it, and it is written under the rule of the VF table, because it
changes the meaning of every acknowledged code.

Counting
~~~~~~~~

The front end shows sample ``t`` of the detector codes in cycle ``t+2``.
In every cycle ``u`` that is not a boundary, with ``enable`` in force, each
cluster ``k`` updates

.. code-block:: text

   count[k]  = min(255, count[k] + o_cross[k])
   severe[k] = severe[k] or (severe_setting != 0 and o_tripped[k]
                             and o_severity[k] >= severe_setting)

with the front-end outputs of cycle ``u``. The severity is read in every
tripped cycle, not only at the crossing, because the crossing is the
shallowest point of a droop, and a droop that deepens after it sets the flag
when it reaches the setting. With ``enable`` low in force the counts and
flags stay 0.

Boundary decision
~~~~~~~~~~~~~~~~~

In every boundary cycle ``b`` the unit decides from its registers as they
stand in ``b``, which hold what was counted up to cycle ``b-1``, and from
the settings of cycle ``b``. A crossing or a severe trip seen in cycle
``b`` itself counts toward the next decision. The new levels, counts, calm
counts, flags, period counter and the three pulses are seen in cycle
``b+1``, and a register read whose setup phase is cycle ``b+1`` is the first
to show them.

With ``enable`` low in cycle ``b``, every level becomes ``GB_MAX``, every
count, calm count, severe flag and raised flag becomes 0, the period
counter becomes 0, no pulse is sent, and nothing seen in cycle ``b`` is
counted.

With ``enable`` high, ``P`` the period (256 for 0), ``hi = max_level`` and
``lo = min(min_level, max_level)``:

.. code-block:: text

   period_end  = (period_left == 1)
   period_left = (period_left <= 1) ? P : period_left - 1

and for each cluster, with its registers as they stand:

.. code-block:: text

   if severe or count >= high:                        raise
       R      = severe ? hi : (level >= hi ? level : level + 1)
       count  = 0, severe = 0, calm = 0
       raised = not period_end
       max_evt when level >= hi
   else if period_end:
       if not raised and count <= low:                calm period
           c = min(calm + 1, 15)
           if c >= calm_setting:  R = max(level - 1, 0), calm = 0, lower rule
           else:                  R = level,             calm = c
       else:
           R = level, calm = 0
       count = 0, severe = 0, raised = 0
   else:
       R = level
   level = min(max(R, lo), hi)

after which the crossing and the severe trip of cycle ``b`` are added as in
any other cycle. ``raised`` is a flag per cluster, so that a cluster raised
during a period is not calm at its end. A raise at the period end starts
the next period clean, and the lowering needs ``calm`` whole periods after
it.

``o_raise_evt[k]`` pulses when the raise rule fired and the new level is
above the old one, and ``o_lower_evt[k]`` when the lower rule fired and the
new level is below the old one. A level moved only by ``GB_MIN``,
``GB_MAX`` or ``enable`` sends no pulse. ``o_max_evt`` pulses when the
raise rule fired for any cluster whose level was at or above ``hi``,
because the droops then stay frequent at the full guardband. The period
counter is shared by all clusters and reloads from the value in force when
it expires. The first enabled boundary after reset or after ``enable`` was
low loads it without ending a period, so the first period ends ``P``
boundaries later.

The domain levels ``o_dom_level`` are loaded from the new cluster levels in
the same cycle, so they also change in cycle ``b+1``.

Use of the levels
~~~~~~~~~~~~~~~~~

The level decided at the boundary of epoch ``n`` is used as follows.

* The allocator prices each domain at the larger of its voltage domain's
  decided level and the level that voltage domain had acknowledged in the
  grant cycle, so an allocation stays an upper bound on the domain's power
  through the move (see Budget allocator).
* The DVFS sequencer loads the decided levels with the allocator's targets
  in epoch cycle 645 and uses them from epoch cycle 646, so a level change and
  a P-state change of one epoch make one voltage move. A new move started
  from then until the next load carries the level. A retry and the recovery
  after an error keep the code of the move they repeat (see DVFS sequencer).
* The estimator weighs each core's events with the scale of the
  acknowledged (index, level) pair before and after its domain's one change
  in the counted epoch (see Power estimator).

Statistics and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

Each cluster counts its raise and lower pulses in 16-bit saturating
counters, ``GB_RAISES(k)`` and ``GB_LOWERS(k)``. The register block adds a
pulse of cycle ``b+1`` at the end of that cycle, so a read whose setup
phase is cycle ``b+2`` is the first to show it. A write of any value
clears a counter (WC) at the end of its access phase, and a pulse in that
same cycle is counted after the clear, so the counter reads 1. ``o_max_evt``
sets ``IRQ_STATUS.GB_MAX_RAISE`` (bit 12) at the end of cycle ``b+1``.

Reset
~~~~~

A reset sets every level, count, calm count, severe flag, raised flag and
the period counter to 0, the unit's copy of the settings to their reset
values and the counters to 0, like the rest of the block. The DVFS sequencer
then requests level 0, and a move outstanding at the reset is dropped with
the rest of its state.

Outcomes in one cycle
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - A write of a setting completes in the cycle before a boundary
     - The boundary uses the new value
   * - A write of a setting completes in the boundary cycle
     - The boundary uses the old value. The new one is used from the next
       boundary on
   * - A crossing, or a severe trip, in the boundary cycle
     - It counts toward the next decision, also after a raise or a period
       end at that boundary
   * - A period end and a raise of one cluster at one boundary
     - The raise wins. The cluster is not calm, and its next period starts
       clean
   * - ``enable`` 0 at a boundary
     - Every level is ``GB_MAX`` from ``b+1``, and nothing counts until a
       boundary with ``enable`` 1
   * - ``GB_MIN`` above ``GB_MAX``
     - Every level is at most ``GB_MAX``, and the minimum is ``GB_MAX``
   * - A raise requested at ``GB_MAX``
     - The level holds, the counts clear, ``o_max_evt`` pulses, no raise
       pulse
   * - The lower rule at the lowest level
     - The level holds, the calm count clears, no lower pulse
   * - A counter clear and a pulse of the same counter
     - The counter reads 1
   * - A level change while a voltage move is outstanding, in its retry or
       in error
     - The move keeps its code. The level is carried by the next new move
       (see DVFS sequencer)
   * - A reset cycle and any of the above
     - The reset wins

Throttle distribution tree
--------------------------

The throttle distribution tree (``lat_thr_tree``) carries one word a cycle
from a single input to the 64 core ports. It is the 4-ary 3-stage butterfly
seen from one input, with destination-tag routing as described in
*Principles and Practices of Interconnection Networks* (Dally and Towles),
chapter 2, section 2.3. Each stage has one register per node and consumes
two bits of the 6-bit core address, most significant first.

.. list-table:: Tree stages
   :header-rows: 1

   * - Stage
     - Registers
     - Node ``n`` serves
     - Address bits consumed
   * - 1
     - 4
     - throttle group ``n`` (cores ``16n`` to ``16n+15``)
     - ``dest[5:4]``
   * - 2
     - 16
     - cluster ``n`` (cores ``4n`` to ``4n+3``)
     - ``dest[3:2]``
   * - 3
     - 64
     - core ``n`` (the core port registers)
     - ``dest[1:0]``

A word that enters the tree in cycle ``t`` is registered by stage 1 at the
end of ``t`` and is visible at the core ports in cycle ``t+3``. The word has
three lanes that move side by side. No lane waits for another, and nothing
in the tree stalls.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_thr_level``
     - in
     - 4 x 3
     - Throttle level per group, sampled every cycle
   * - ``i_epoch``
     - in
     - 1
     - Epoch strobe, high at epoch cycle 0
   * - ``i_ps_req``
     - in
     - ``NREQ``
     - P-state request per requester, held until granted
   * - ``i_ps_cmd``
     - in
     - ``NREQ`` x ``ps_cmd_t``
     - P-state command per requester, held with its request
   * - ``o_ps_gnt``
     - out
     - ``NREQ``
     - Grant, combinational, at most one bit high
   * - ``o_core_thr_level``
     - out
     - 64 x 3
     - Held throttle level per core
   * - ``o_core_thr_update``
     - out
     - 64
     - High in the cycle the core's throttle level changes
   * - ``o_core_pstate``
     - out
     - 64 x 4
     - Held P-state code per core
   * - ``o_core_pstate_update``
     - out
     - 64
     - High in the cycle a P-state command lands at the core
   * - ``o_core_epoch``
     - out
     - 64
     - Epoch strobe per core

``NREQ`` is the number of frequency domains ``NF`` (16 in the rail build, 64
in the ivr build). Every core output is a register of stage 3. Reset clears
every tree register, so all core outputs are 0 in the first cycle after
reset and the pipeline holds no word from before the reset.

Throttle lane
~~~~~~~~~~~~~

Stage 1 node ``g`` registers ``i_thr_level[g]`` every cycle. Stage 2 node
``k`` copies the level of stage 1 node ``k >> 2``, and core port ``c`` copies
the level of stage 2 node ``c >> 2``. The core level is

``o_core_thr_level[c](t) = i_thr_level[c >> 4](t - 3)``

when ``i_rst_n`` was high in each of the cycles ``t-3`` to ``t-1``, and 0
otherwise. The same rule, with 0 for a cycle touched by reset, holds for the
other two lanes.

Outside reset, ``o_core_thr_update[c]`` is high in exactly the cycles where
``o_core_thr_level[c]`` differs from its value in the previous cycle. The
first reset edge clears the level without a strobe, and the strobe is 0 in
cycle 0. Because the lower stages broadcast, every
core of a group changes level in the same cycle.

P-state lane
~~~~~~~~~~~~

A round-robin arbiter in front of stage 1 serves the ``NREQ`` requesters.
A requester raises ``i_ps_req[r]`` with its command on ``i_ps_cmd[r]`` and
must hold both unchanged until the cycle in which ``o_ps_gnt[r]`` is high.
It may drop the request in the grant cycle or present a new command in the
next cycle. The ``valid`` field of ``i_ps_cmd`` is ignored, because the
request bit is what counts.

The arbiter keeps a pointer ``ptr`` (reset 0). In each cycle it grants the
first requester at or after the pointer in the cyclic order ``ptr``,
``ptr+1``, ..., ``NREQ-1``, 0, ..., ``ptr-1``. In a cycle with a grant to
``r`` the pointer becomes ``(r + 1) mod NREQ``. In a cycle without a request
the pointer holds. ``o_ps_gnt`` is a function of ``i_ps_req``, the pointer
and ``i_rst_n`` only, so it is combinational from the requests. It is 0
while ``i_rst_n`` is low. A requester that holds its request is therefore
granted at the latest in the ``NREQ``-th cycle of its request, after at most
``NREQ-1`` grants to others. A command lost to a reset in the cycles after
its grant is not sent again by the tree.

The granted command enters stage 1 in its grant cycle ``t`` and lands at
every addressed core in cycle ``t+3``. At most one command enters a cycle,
so at most one command lands a cycle and two commands never meet at a
core. A command addresses these cores:

.. list-table:: P-state addressing
   :header-rows: 1

   * - ``mode``
     - Cores addressed
   * - ``PS_MODE_CORE`` (0)
     - Core ``dest``
   * - ``PS_MODE_CLUSTER`` (1)
     - Cores ``4*dest[5:2]`` to ``4*dest[5:2]+3``, ``dest[1:0]`` ignored
   * - ``PS_MODE_GROUP`` (2)
     - Every core of each group ``g`` with ``group_mask[g]`` set, ``dest`` ignored
   * - ``PS_MODE_BCAST`` (3)
     - All 64 cores, ``dest`` and ``group_mask`` ignored

``group_mask`` is ignored in every mode but ``PS_MODE_GROUP``. A group
command with an empty mask addresses no core.

In cycle ``t+3`` every addressed core has ``o_core_pstate_update[c]`` high
and ``o_core_pstate[c]`` equal to the command's ``pstate``. Every other core
keeps its code, and its update bit stays low. A command that repeats the
code a core already holds still raises its update bit. Only the valid bit of
an addressed node moves down the tree, so an unaddressed port never pulses.

Epoch lane
~~~~~~~~~~

``i_epoch`` passes through the three stages unchanged, so
``o_core_epoch[c](t) = i_epoch(t - 3)`` for every core. With ``i_epoch`` driven by the epoch start,
``o_core_epoch`` is high at epoch cycle 3 at all 64 cores.

Current and thermal limiter
---------------------------

The limiter (``lat_cur_therm``) watches the four rail-current samples and the
sixteen thermal codes. A rail whose current stays above its limit for a
programmed number of consecutive samples trips the throttle channel of its
group in the sample cycle and holds it until the current has stayed at or
below the limit for another programmed number of samples. Rail ``r`` feeds
group ``r``. The latest current and thermal readings go to the registers,
the estimator and the capping controller.

.. list-table:: Limiter ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``ct_cfg_t``
     - Limiter settings in force in this cycle
   * - ``i_cur_valid``, ``i_cur_sample``
     - in
     - 4, 4 x 12
     - Rail-current sample per rail, taken in a cycle with its valid high
   * - ``i_therm_valid``, ``i_therm_code``
     - in
     - 16, 16 x 10
     - Thermal code per cluster, taken in a cycle with its valid high
   * - ``o_cur_trip``
     - out
     - 4
     - Trip of rail ``r``, combinational, high only in the cycle of the tripping sample
   * - ``o_cur_hold``
     - out
     - 4
     - Rail ``r`` holds its throttle, registered, reset 0
   * - ``o_cur_latest``
     - out
     - 4 x 12
     - Latest valid current sample, registered, reset 0
   * - ``o_therm_latest``
     - out
     - 16 x 10
     - Latest valid thermal code, registered, reset 0
   * - ``o_therm_over``
     - out
     - 16
     - ``o_therm_latest[k] > therm_limit[k]``, combinational, a level

.. list-table:: Limiter settings (``ct_cfg_t``)
   :header-rows: 1

   * - Field
     - Register
     - Width
     - Use
   * - ``cur_limit[r]``
     - ``CT_CUR_LIMIT(r)`` [11:0]
     - 12
     - Current limit of rail ``r``. A sample above it is over
   * - ``trip_count``
     - ``CT_TRIP_COUNT`` [3:0]
     - 4
     - Consecutive over samples that trip, 0 is taken as 1
   * - ``release_count``
     - ``CT_RELEASE_COUNT`` [3:0]
     - 4
     - Consecutive samples at or below the limit that release the hold, 0 is taken as 1
   * - ``cur_level``
     - ``CT_CUR_LEVEL`` [2:0]
     - 3
     - Throttle level of a current trip, used by the droop sequencer
   * - ``therm_limit[k]``
     - ``CT_THERM_LIMIT(k)`` [9:0]
     - 10
     - Thermal limit of cluster ``k``

Rail current
~~~~~~~~~~~~

Each rail has a hold flag ``H`` and two 4-bit counters, the over count ``a``
and the under count ``b``, all reset to 0. Only a cycle in which
``i_cur_valid[r]`` is high is a sample, and nothing changes in any other
cycle. For a sample ``x`` in cycle ``s``, with the settings in force in
cycle ``s``, ``over`` is ``x > cur_limit[r]`` and ``N`` and ``M`` are
``trip_count`` and ``release_count`` with 0 taken as 1. The rail updates as
follows.

.. list-table:: Rail update on a sample
   :header-rows: 1

   * - State
     - Sample
     - Result
   * - ``H`` = 0
     - over, ``a + 1 >= N``
     - ``o_cur_trip[r]`` high in cycle ``s``, ``H`` set, ``a`` and ``b`` cleared
   * - ``H`` = 0
     - over, ``a + 1 < N``
     - ``a`` incremented
   * - ``H`` = 0
     - not over
     - ``a`` cleared
   * - ``H`` = 1
     - not over, ``b + 1 >= M``
     - ``H`` cleared, ``b`` cleared
   * - ``H`` = 1
     - not over, ``b + 1 < M``
     - ``b`` incremented
   * - ``H`` = 1
     - over
     - ``b`` cleared, no trip

``o_cur_hold[r]`` shows ``H``, so it rises in cycle ``s+1`` after the
tripping sample and falls in the cycle after the releasing sample. An over
sample during a hold neither trips again nor extends the hold by itself,
but it restarts the count of under samples. After a release the over count
starts from 0, so a new trip needs ``N`` new consecutive over samples. A
lower ``trip_count`` or ``release_count`` written while a count is running
applies to the next sample, which trips or releases at once when the count
already reaches it.

``o_cur_trip[r]`` is formed from the sample port in the sample cycle, so the
droop sequencer registers the trip at ``cur_level`` in cycle ``s+1`` and the
core ports of group ``r`` change in cycle ``s+4``. It is low while
``i_rst_n`` is low.

``o_cur_latest[r]`` takes every valid sample, so it shows the sample of
cycle ``s`` from cycle ``s+1``.

Thermal codes
~~~~~~~~~~~~~

``o_therm_latest[k]`` takes every code with ``i_therm_valid[k]`` high and
shows it from the next cycle. ``o_therm_over[k]`` compares the latest code
with the limit in force in the same cycle, so a limit write changes it from
the cycle after the write completes, and a new code from the cycle after
its sample. With the reset code of 0 no cluster is over.

Telemetry collection tree
-------------------------

The telemetry collection tree (``lat_tlm_tree``) gathers the event counts of
the 64 cores into one beat a cycle for the estimator. It is the reverse of
the throttle tree, a radix-4 concentrator with three stages and two
registers per stage. Every core owns four fixed slots in each epoch, and
every node selects its input from the slot counter, so two beats can never
meet at a node and no beat is dropped.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_epoch_cycle``
     - in
     - 10
     - Epoch cycle from the timebase, counts up by one every cycle
   * - ``i_tlm_valid``
     - in
     - 64
     - Beat valid per core
   * - ``i_tlm_data``
     - in
     - 64 x 32
     - Beat data per core, events ``2b`` in ``[15:0]`` and ``2b+1`` in ``[31:16]``
   * - ``i_core_pg``
     - in
     - 64
     - Core power-gated
   * - ``o_beat``
     - out
     - ``tlm_beat_t``
     - Beat at the root: ``valid``, ``slot`` (8), ``absent``, ``data`` (32)
   * - ``o_missing``
     - out
     - 64
     - One-cycle pulse per missing beat of a core
   * - ``o_oos``
     - out
     - 64
     - One-cycle pulse per out-of-slot valid of a core

Slots
~~~~~

A slot cycle is an epoch cycle ``e`` with ``16 <= e <= 271``. Its slot is
``s = e - 16`` (0 to 255), owned by core ``c = s >> 2`` for its beat
``b = s & 3``. In the slot cycle the tree samples the owner's inputs and
forms the beat of slot ``s``:

.. list-table:: Beat formed in slot cycle ``e``
   :header-rows: 1

   * - ``i_core_pg[c]``
     - ``i_tlm_valid[c]``
     - ``absent``
     - ``data``
     - Error pulse in cycle ``e+1``
   * - 1
     - any
     - 1
     - 0
     - none
   * - 0
     - 1
     - 0
     - ``i_tlm_data[c]``
     - none
   * - 0
     - 0
     - 0
     - 0
     - ``o_missing[c]``

The beat leaves the root six cycles after its slot cycle. In epoch cycle
``22 + s`` the root shows ``o_beat.valid = 1``, ``o_beat.slot = s`` and the
beat's ``absent`` and ``data``. Every slot of every epoch is delivered this
way, whether the beat is present, absent or missing, so the root carries
exactly 256 beats in slot order at epoch cycles 22 to 277. In every other
cycle every field of ``o_beat`` is 0.

Routing
~~~~~~~

Stage 1 has 16 nodes, one per cluster of four cores, stage 2 has 4 nodes,
one per group of four clusters, and the root is the third stage. Every node
has two registers, and a beat moves on by one register a cycle. The beat of
slot ``s``, formed in slot cycle ``e``, is held in these registers:

.. list-table:: Registers holding the beat of slot ``s``
   :header-rows: 1

   * - Stage
     - Node
     - First register
     - Second register
   * - 1
     - Cluster ``s >> 4``
     - Cycle ``e+1``
     - Cycle ``e+2``
   * - 2
     - Group ``s >> 6``
     - Cycle ``e+3``
     - Cycle ``e+4``
   * - Root
     - Root
     - Cycle ``e+5``
     - Cycle ``e+6``

A register that holds no beat holds zeros in its live flag, absent flag and
data, so at most one node of each register level is non-zero in a cycle. The
second root register drives ``o_beat``.

Errors
~~~~~~

A valid from core ``c`` in a cycle ``e`` that is not one of its own four
slot cycles (``16 + 4c`` to ``16 + 4c + 3``) is ignored and raises
``o_oos[c]`` in cycle ``e+1``. This holds whatever ``i_core_pg[c]`` is and
outside the slot window too. Data is taken only when the valid is high in
the core's own slot. A valid from a power-gated core in its own slot is
ignored and raises no error, because the beat is absent. ``o_missing[c]`` and
``o_oos[c]`` can each pulse up to four times an epoch, and several cores can
raise ``o_oos`` in the same cycle.

Reset
~~~~~

Reset clears every tree register, so every output is 0 in the first cycle
after reset. Inputs are ignored while ``i_rst_n`` is low. A beat is lost if
``i_rst_n`` is low in any cycle from its slot cycle ``e`` to ``e+5``. Because
the timebase restarts with the tree, the first epoch after a reset delivers
all 256 slots again.

Power estimator
---------------

The power estimator (``lat_estimator``) turns the event counts of one epoch
into milliwatts. During epoch ``n+1`` it reads the 256 telemetry beats that
carry the counts of epoch ``n`` (the counted epoch), weighs them by the
P-state and guardband level that each core ran at, adds the leakage of every
present core and reports the three results once, at epoch cycle 292. Every
step is integer arithmetic, so you can reproduce each result bit for bit
from the rules below.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``est_cfg_t``
     - Weight table, leakage table and the two scales (epoch group)
   * - ``i_epoch_start``, ``i_epoch_cycle``
     - in
     - 1, 10
     - Epoch strobe (high exactly when the epoch cycle is 0) and epoch cycle
   * - ``i_beat``
     - in
     - ``tlm_beat_t``
     - Telemetry beat from the root of the collection tree
   * - ``i_vrep``
     - in
     - ``NV`` x ``vrep_t``
     - Voltage report per voltage domain for the counted epoch
   * - ``i_gb_scale``
     - in
     - ``gb_scale_tab_t``
     - Guardband scale of levels 1 to 3 by P-state row, 3 x 16 x 12
   * - ``i_therm_code``
     - in
     - 16 x 10
     - Latest thermal code per cluster
   * - ``i_core_pg``
     - in
     - 64
     - Core power-gated
   * - ``o_valid``
     - out
     - 1
     - One-cycle strobe in the cycle the results change
   * - ``o_total_mw``, ``o_dyn_mw``, ``o_leak_mw``
     - out
     - 20, 20, 20
     - Epoch power, dynamic part and leakage part, unsigned milliwatts

Timing
~~~~~~

All cycles below are epoch cycles of the epoch in which the estimate is
computed.

.. list-table::
   :header-rows: 1

   * - Epoch cycle
     - Action
   * - 0
     - ``i_core_pg`` and ``i_therm_code`` are sampled. The dynamic
       accumulator and the leakage sum are cleared
   * - 1 to 279
     - A beat with ``valid`` high is accumulated. Beats in any other cycle
       are ignored
   * - 2 to 65
     - Core ``c`` reads the voltage code of its domain in cycle ``2 + c``
   * - 292
     - ``o_valid`` is high for one cycle and the three results change in
       that cycle. They hold until the next update

``i_vrep`` must be stable from epoch cycle 1 to 280, and ``i_cfg`` and
``i_gb_scale`` from epoch cycle 1 to 291. All three hold in the full design,
because the voltage report is registered at the boundary and the estimator
tables and the guardband scales commit together at the boundary.

No result is produced in the epoch that begins at the first ``i_epoch_start``
after reset (epoch 0 of the timebase), because that epoch has no counted
epoch before it. Every later epoch produces exactly one ``o_valid``. The
calculation still runs in epoch 0, but its results are discarded. Reset sets
``o_valid`` and all three results to 0.

Dynamic power
~~~~~~~~~~~~~

A beat carries slot ``s`` (``i_beat.slot``), which names core ``c = s >> 2``
and beat ``b = s & 3``. Its data holds two 16-bit counts: ``k0 =
data[15:0]`` for event ``2b`` and ``k1 = data[31:16]`` for event ``2b+1``.
A beat with ``absent`` set counts as zero whatever its data. The estimator
does not check slot order or duplicates. Every accepted beat is added.

Core ``c`` belongs to voltage domain ``d = c / CORES_PER_V`` (``c >> 4`` in
the rail build, ``c`` in the ivr build). From ``i_vrep[d]`` it takes the
pair before the epoch's change (``old_idx``, ``old_level``), the pair after
it (``new_idx``, ``new_level``) and ``n = min(n_old, 1024)``. The weight
table ``W[p][e] = i_cfg.weight[p][e]`` (12-bit unsigned) is calibrated at
the table voltage of each row, so the row's weight is first scaled for the
guardband level of the pair. The scale ``S(L, p)`` has 10 fraction bits and
is exactly 1.0 at level 0, which has no table entry:

.. code-block:: text

   S(L, p) = 1024                  if L = 0
             i_gb_scale[L][p]      if L = 1 to 3

   Wo(e) = (W[old_idx][e] * S(old_level, old_idx)) >> 10
   Wn(e) = (W[new_idx][e] * S(new_level, new_idx)) >> 10

   w(e)  = floor((Wo(e) * n + Wn(e) * (1024 - n)) / 1024)

A scale is the energy of an event at the code that the pair requests
divided by its energy at the row's table voltage, about the square of the
voltage ratio. It is indexed by the acknowledged P-state index, not by the
voltage code, so you calibrate ``GB_EST_SCALE[L][p]`` for the code that row
``p`` actually requests at level ``L``, saturation at 255 included. A scaled
weight lies in 0 to 16376 (14 bits), and so does ``w(e)``. The RTL computes
``w(e)`` as ``Wn(e) + (((Wo(e) - Wn(e)) * n) >>> 10)``, which is the same
number. The beat adds ``k0 * w(2b) + k1 * w(2b+1)`` to the dynamic
accumulator ``dyn_acc``, an unsigned 40-bit register. Because a beat can be
accepted in every cycle of the window, the largest possible sum is 558
counts of 65535 at weight 16376, which is below ``2^40``, so it never wraps.
After the last beat:

.. code-block:: text

   dyn_mw = min((dyn_acc * i_cfg.dyn_scale) >> 24, 0xFFFFF)

``dyn_scale`` is 16-bit unsigned, so ``dyn_scale / 2^24`` is the energy of
one weight unit in milliwatts.

Leakage
~~~~~~~

A core is present when its ``i_core_pg`` bit was low in epoch cycle 0. For a
present core ``c`` the estimator takes the voltage code ``v =
i_vrep[d].vcode`` of its domain and the thermal code ``t`` that cluster ``c
>> 2`` had on ``i_therm_code`` in epoch cycle 0. With ``L[i][j] =
i_cfg.leak[i][j]`` (16-bit unsigned, row ``i`` by voltage, column ``j`` by
temperature):

.. code-block:: text

   i  = v[7:4]            fv = v[3:0]         i1 = min(i + 1, 15)
   j  = t[9:7]            ft = t[6:0]         j1 = min(j + 1, 7)

   leak_core = ( L[i ][j ] * (16 - fv) * (128 - ft)
               + L[i1][j ] * fv        * (128 - ft)
               + L[i ][j1] * (16 - fv) * ft
               + L[i1][j1] * fv        * ft ) >> 11

The bracket is at most ``65535 * 2048``, so ``leak_core`` fits 16 bits.
An absent core adds nothing. The sum over the present cores, ``leak_sum``,
fits 22 bits, and:

.. code-block:: text

   leak_mw  = min((leak_sum * i_cfg.leak_scale) >> 16, 0xFFFFF)
   total_mw = min(dyn_mw + leak_mw, 0xFFFFF)

The results appear as ``o_dyn_mw = dyn_mw``, ``o_leak_mw = leak_mw`` and
``o_total_mw = total_mw``. Every shift above is a floor shift of a
non-negative value.

Worked example
~~~~~~~~~~~~~~

One core reports count 1000 for event 0 and nothing else. Its domain went
from ``old_idx`` 2 to ``new_idx`` 5 with ``n_old`` 256, and ``W[2][0]`` is
100 and ``W[5][0]`` is 300. Then ``w(0) = floor((100 * 256 + 300 * 768) /
1024) = 250`` and ``dyn_acc = 250000``. With ``dyn_scale`` 0x8000,
``dyn_mw = (250000 * 32768) >> 24 = 488``.

If the same move also took the domain from level 0 to level 2 and
``i_gb_scale[2][5]`` is 1300, then ``Wo(0) = 100``, ``Wn(0) = (300 * 1300)
>> 10 = 380``, ``w(0) = floor((100 * 256 + 380 * 768) / 1024) = 310`` and
``dyn_mw = (310000 * 32768) >> 24 = 605``.

A present core with ``v`` 0x38 and ``t`` 0x0C0 uses ``i`` 3, ``fv`` 8,
``j`` 1, ``ft`` 64. If every entry of the table is 1000, ``leak_core =
(1000 * 2048) >> 11 = 1000``.

Limit averager
--------------

The limit averager (``lat_limit_avg``) turns each epoch power from the
estimator into the three window values compared against the power limits.
The fast window is the epoch power itself. The short and long windows are
exponentially weighted moving averages, each updated once an epoch with its
own shift. The window boundaries and the commit of limits, shifts and
lengths are handled by the timebase and the register block, so the averager
only uses the shifts in force.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``avg_cfg_t``
     - Active ``short_shift`` and ``long_shift`` (4 bits each)
   * - ``i_est_valid``
     - in
     - 1
     - One-cycle pulse with a new epoch power
   * - ``i_est_mw``
     - in
     - 20
     - Epoch power in mW
   * - ``o_valid``
     - out
     - 1
     - One-cycle pulse, outputs updated
   * - ``o_fast_mw``
     - out
     - 20
     - Fast window, the last epoch power
   * - ``o_short_mw``
     - out
     - 20
     - Short window average, integer mW
   * - ``o_long_mw``
     - out
     - 20
     - Long window average, integer mW

Update
~~~~~~

Each window keeps a 28-bit unsigned state ``S`` with 20 integer and 8
fractional bits (mW times 256). When ``i_est_valid`` is high in cycle ``t``,
each window computes, with the power ``P = i_est_mw`` and the shift ``k``
read from ``i_cfg`` in the same cycle ``t``:

.. code-block:: text

   diff   = (P << 8) - S                 signed 29-bit, exact
   S_nxt  = S + (diff >>> k)             arithmetic shift, rounds toward minus infinity

In cycle ``t+1`` the new states are in force, ``o_valid`` is high for one
cycle, and the outputs show

.. list-table::
   :header-rows: 1

   * - Output
     - Value from cycle ``t+1`` until the next update
   * - ``o_fast_mw``
     - ``P``
   * - ``o_short_mw``
     - ``S_short[27:8]``, the integer part (truncated)
   * - ``o_long_mw``
     - ``S_long[27:8]``

The short window uses ``short_shift`` and the long window ``long_shift``.
With ``k = 0`` the state becomes ``P << 8`` exactly. In the full design
``i_est_valid`` is the estimator's ``o_valid`` at epoch cycle 292, so the
averager is updated in epoch cycle 293. Nothing else changes the outputs,
and ``o_valid`` is high in no other cycle.

Range
~~~~~

The state never overflows and never goes negative, so no saturation is
needed. Let ``M = (2^20 - 1) * 256``, the largest value of ``P << 8``, and
suppose ``0 <= S <= M``. Then ``diff`` lies in ``[-M, M]``, which fits the
signed 29-bit range. For ``diff >= 0`` the shifted value lies in
``[0, diff]``, so ``S <= S_nxt <= P << 8 <= M``. For ``diff < 0`` it lies in
``[diff, -1]``, so ``0 <= P << 8 <= S_nxt < S``. The state starts at 0 and
therefore stays in ``[0, M]`` for ever. Note that floor rounding makes a
falling average always move by at least one fractional step, so it reaches
``P << 8`` exactly. A rising average stops short of ``P << 8`` by less than
``2^k`` fractional steps once the difference shifts to zero.

Reset
~~~~~

Reset clears both states, every output and ``o_valid``. A pulse of
``i_est_valid`` while ``i_rst_n`` is low is ignored.

Capping controller
------------------

The capping controller (``lat_cap_ctrl``) runs once an epoch, started by the
averager's ``i_avg_valid`` strobe. It forms a scaled headroom for each of the
23 limits, takes the smallest one over the enabled limits as the error
``e``, and runs a position-form PI loop with anti-windup that turns ``e``
into the granted budget. One multiplier is shared by the whole calculation,
one limit a cycle, so the grant is ready exactly 32 cycles after the start.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``cap_cfg_t``
     - Power limits, limit enables, gains, Kp, Ki, minimum and maximum grant
   * - ``i_ct_cfg``
     - in
     - ``ct_cfg_t``
     - Rail-current limits and thermal limits (other fields unused)
   * - ``i_avg_valid``
     - in
     - 1
     - Start strobe, one cycle an epoch
   * - ``i_fast_mw``, ``i_short_mw``, ``i_long_mw``
     - in
     - 20, 20, 20
     - Window averages in milliwatts
   * - ``i_cur_latest``
     - in
     - 4 x 12
     - Latest current code per rail
   * - ``i_therm_latest``
     - in
     - 16 x 10
     - Latest thermal code per cluster
   * - ``i_floor_sum``
     - in
     - 20
     - Sum of the floors of the present allocation domains, in milliwatts
   * - ``o_valid``
     - out
     - 1
     - One-cycle strobe in the cycle the outputs change
   * - ``o_grant_mw``
     - out
     - 20
     - Granted budget in milliwatts
   * - ``o_integ``
     - out
     - 34, signed
     - Integrator ``I``, milliwatts with 12 fractional bits
   * - ``o_headroom``
     - out
     - 24, signed
     - Error ``e`` of the last run
   * - ``o_bind``
     - out
     - 5
     - Index of the binding limit, 31 when no limit is enabled
   * - ``o_sat_hi``, ``o_sat_lo``
     - out
     - 1, 1
     - The unclamped grant was above the top or below the bottom of the range

Timing
~~~~~~

Call the cycle in which ``i_avg_valid`` is high cycle ``A``. Every input and
every setting the controller uses is sampled in cycle ``A`` only. In cycle
``A + 32`` ``o_valid`` is high for one cycle and all six outputs change
together. They hold until the next run. The controller is busy from ``A + 1``
to ``A + 31``, and a strobe of ``i_avg_valid`` in that time is ignored. In
the full design ``A`` is epoch cycle 293, so the grant is ready in epoch
cycle 325 and the controller is idle long before the next boundary.

In the full design ``i_floor_sum`` is the allocator's ``o_floor_sum`` as it
stands in cycle ``A``. That is the floor sum of the allocator run of the
previous epoch, with the floors and present cores of that run, or 0 before
the first allocator run after reset.

Reset sets ``I``, ``o_grant_mw``, ``o_headroom``, ``o_sat_hi``,
``o_sat_lo`` and ``o_valid`` to 0 and ``o_bind`` to 31. A reset abandons a
run that is in progress or in its ``o_valid`` cycle, and no result of that
run reaches the allocator or the registers. The estimator gives no result in
epoch 0, so the first grant after reset is ready in epoch cycle 325 of epoch
1 (cycle 1349), computed with ``I = 0`` and a floor sum of 0.

Headroom
~~~~~~~~

The signed difference of limit ``i`` is formed from the values sampled in
cycle ``A``:

.. list-table::
   :header-rows: 1

   * - Index ``i``
     - Limit
     - Difference
   * - 0
     - Fast window
     - ``limit_mw[0] - i_fast_mw``
   * - 1
     - Short window
     - ``limit_mw[1] - i_short_mw``
   * - 2
     - Long window
     - ``limit_mw[2] - i_long_mw``
   * - 3 to 6
     - Rail current ``r = i - 3``
     - ``i_ct_cfg.cur_limit[r] - i_cur_latest[r]``
   * - 7 to 22
     - Thermal, cluster ``k = i - 7``
     - ``i_ct_cfg.therm_limit[k] - i_therm_latest[k]``

Each difference is exact (at most 21 bits signed). It is scaled by the gain
``gain[i]``, unsigned Q8.8, and saturated:

.. code-block:: text

   h[i] = sat24((diff[i] * gain[i]) >>> 8)

``>>>`` is the arithmetic shift, a floor toward minus infinity, and
``sat24`` clamps to -8388608 .. 8388607. A limit with ``limit_en[i]`` low
is skipped. ``e`` is the smallest ``h[i]`` over the enabled limits and
``o_bind`` is its index, the lowest index on a tie. With no limit enabled,
``e = 8388607`` and ``o_bind = 31``.

PI loop
~~~~~~~

Kp and Ki are unsigned Q4.12 (``i_cfg.kp``, ``i_cfg.ki``). The integrator
``I`` is signed with 12 fractional bits and is held in 34 bits. The range
of the grant comes from the settings and the floor sum:

.. code-block:: text

   lo = max(min_mw, i_floor_sum)
   hi = min(max_mw, limit_mw[0])
   if lo > hi: lo = hi

Then, with ``I`` the integrator before the run:

.. code-block:: text

   u      = I + kp * e                     (42-bit signed, exact)
   g      = u >>> 12                       (floor)
   sat_hi = g > hi
   sat_lo = g < lo
   grant  = min(max(g, lo), hi)
   hold   = (sat_hi and e > 0) or (sat_lo and e < 0)
   s      = I if hold else I + ki * e      (42-bit signed, exact)
   I_new  = min(max(s, lo * 4096), hi * 4096)

No intermediate can wrap: ``kp * e`` and ``ki * e`` are below ``2^39`` in
magnitude, ``I`` lies in 0 to ``0xFFFFF * 4096`` after every run, and each
sum is kept in 42 bits. Because ``I`` is clamped to the grant range every
run, a large headroom held for any number of epochs leaves ``I`` at ``hi *
4096``, whatever Ki is. Integration away from a saturated side is never
held, so the loop leaves a clamp as soon as the error changes sign.

The outputs are ``o_grant_mw = grant``, ``o_integ = I_new``, ``o_headroom
= e``, ``o_sat_hi = sat_hi`` and ``o_sat_lo = sat_lo``. ``I_new`` is the
``I`` of the next run.

Worked example
~~~~~~~~~~~~~~

Only limit 0 is enabled, with gain 0x0100, ``limit_mw[0]`` 200000 and a
fast average of 190000, so ``e = 10000``. With ``I = 150000 * 4096``,
``kp`` 0x0800, ``ki`` 0x0400, ``min_mw`` 0, ``max_mw`` 0xFFFFF and a floor
sum of 20000, the range is 20000 to 200000. Then ``u = 614400000 + 2048 *
10000``, ``g = 155000``, no flag is set and the grant is 155000. ``I_new =
614400000 + 1024 * 10000 = 624640000`` (152500 mW).

Budget allocator
----------------

The budget allocator turns the granted budget of the capping controller into
one P-state target per allocation domain. The rail build (``lat_alloc_rail``)
has 16 domains, one per cluster. The ivr build (``lat_alloc_ivr``) has 64
domains, one per core. The allocator runs once per grant. It fills a water
level over the present domains by weight, floor and ceiling, quantizes each
allocation to the highest P-state whose full-activity power fits, and hands
the remainder out one P-state at a time from a pointer that rotates every
run. In the rail build a cluster is priced at the voltage of its rail, and
P-states are lowered until the rail-priced total fits before the remainder
is handed out. Every domain is priced at the guardband level of its voltage
domain, so the prices follow the voltage that the regulators actually carry.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``alloc_cfg_t``
     - Active allocator tables, constant while a run is in progress
   * - ``i_gb_vsq``
     - in
     - ``gb_vsq_tab_t``
     - Voltage terms of guardband levels 1 to 3 (``ALLOC_VSQ_GB``), committed
       with the allocator tables and constant while a run is in progress
   * - ``i_gb_level``
     - in
     - ``NV`` x 2
     - Decided guardband level per voltage domain (``lat_guardband``
       ``o_dom_level``), sampled with ``i_grant_valid``
   * - ``i_ack_level``
     - in
     - ``NV`` x 2
     - Acknowledged guardband level per voltage domain (DVFS ``o_vlevel``),
       sampled with ``i_grant_valid``
   * - ``i_epoch_start``
     - in
     - 1
     - Epoch strobe at epoch cycle 0. It has no effect on the outputs
   * - ``i_grant_valid``
     - in
     - 1
     - One-cycle pulse that starts a run
   * - ``i_grant_mw``
     - in
     - 20
     - Budget ``B`` in mW, sampled with ``i_grant_valid``
   * - ``i_core_pg``
     - in
     - 64
     - Core power-gated, sampled with ``i_grant_valid``
   * - ``o_valid``
     - out
     - 1
     - One-cycle pulse, the three outputs below updated in the same cycle
   * - ``o_target``
     - out
     - ``NA`` x 4
     - P-state target per domain
   * - ``o_floor_sum``
     - out
     - 20
     - Sum of the floors of the present domains, saturated to ``0xFFFFF``
   * - ``o_floor_limit``
     - out
     - 1
     - The floors of the present domains exceed ``B``

The outputs hold their values from the ``o_valid`` cycle until the next
``o_valid``. Their reset values are 0 (every target P0, floor sum 0, flag
low).

Timing
~~~~~~

A run starts in the cycle ``t0`` in which ``i_grant_valid`` is high, and
``o_valid`` is high in cycle ``t0 + 320`` in both builds, whatever the data.
In the full design ``t0`` is epoch cycle 325, so the targets are ready in
epoch cycle 645. An ``i_grant_valid`` pulse that arrives while a run is in
progress (from ``t0 + 1`` to ``t0 + 320`` inclusive) is ignored.
The schedule never produces one.

A reset abandons a run in progress. No ``o_valid`` comes for it, the outputs
return to their reset values and the rotation pointer returns to 0. A grant
in the first cycle after reset starts a run normally. The reset is
synchronous, so a reset that is low in cycle ``t0 + 320`` comes too late to
cancel that cycle's ``o_valid`` and targets, which are driven from flops, and
the reset values follow in the next cycle.

Everything that the run reads is sampled or constant. ``B``, the core count
of every domain, the guardband level of every domain and the rotation
pointer are captured in cycle ``t0``. The ``i_cfg`` tables and ``i_gb_vsq``
belong to the epoch group, so they change only at an epoch boundary and are
read during the run without a copy. A commit that changes them between
``t0`` and ``t0 + 320`` is outside the schedule and gives undefined targets.
A level that changes after ``t0`` has no effect on the run.

Domains and present cores
~~~~~~~~~~~~~~~~~~~~~~~~~

The core count ``n_k`` of domain ``k`` is the number of its cores whose
``i_core_pg`` bit is low in cycle ``t0``. In the rail build domain ``k`` is
cluster ``k`` (cores ``4k`` to ``4k+3``, ``n_k`` from 0 to 4). In the ivr
build domain ``k`` is core ``k`` (``n_k`` is 0 or 1). A domain with
``n_k = 0`` is gated. A gated domain gets allocation 0 and target P0, and it
is left out of every sum, every maximum and the promotion below.

The per-domain settings are read from ``i_cfg``: ``weight[k]`` (8 bits),
``floor_mw[k]`` and ``ceil_mw[k]`` (16 bits, mW), ``manual_target[k]``, and
the two 16-entry P-state tables ``pcoef[q]`` and ``vsq[q]`` (16 bits each).
``i_gb_vsq`` adds one 16-entry ``vsq`` row for each of the guardband levels
1 to 3.

Floor sum and floor limit
~~~~~~~~~~~~~~~~~~~~~~~~~

The floor sum ``F`` is the sum of ``floor_mw[k]`` over the present domains,
kept exact in 22 bits. ``o_floor_sum`` is ``min(F, 0xFFFFF)``.
``o_floor_limit`` is ``F > B``. Both are produced in every run, manual mode
included.

Water level
~~~~~~~~~~~

The allocation of a present domain at level ``L`` (24 bits, unsigned) is

.. code-block:: text

   x_k(L)     = (L * weight[k]) >> 8                    24 bits, truncated
   alloc_k(L) = max(floor_mw[k], min(x_k(L), ceil_mw[k]))   16 bits

and ``S(L)`` is the sum of ``alloc_k(L)`` over the present domains (exact, 22
bits). At the top level ``0xFFFFFF`` every domain with a non-zero weight
reaches its ceiling, because ``x_k`` is then at least ``0xFFFF``. A domain
with weight 0 stays at its floor. Where ``ceil_mw[k]`` is below
``floor_mw[k]`` the floor wins, and the domain gets its floor at every level.

``L`` is found by successive approximation, most significant bit first:

.. code-block:: text

   L = 0
   for bit in 23 downto 0:
       if S(L | (1 << bit)) <= B:
           L = L | (1 << bit)
   a_k = alloc_k(L)       for every present domain, 0 for a gated one

``alloc_k`` never decreases with ``L``, so ``L`` is the highest level with
``S(L) <= B``, or 0 when even ``S(0) = F`` exceeds ``B``. In that case every
present domain gets exactly its floor.

Prices and quantization
~~~~~~~~~~~~~~~~~~~~~~~

Domain ``k`` sits on voltage domain ``d = k / (NA / NV)``, which is rail
``k / 4`` in the rail build and core ``k`` in the ivr build. Its guardband
level ``G_k`` is taken in cycle ``t0`` from the decided and the acknowledged
level of that voltage domain:

.. code-block:: text

   G_k = max(i_gb_level[d], i_ack_level[d])

The decided level is the one that the DVFS sequencer will request, and the
acknowledged level is the one the regulator holds, so the larger of the two
keeps an allocation an upper bound on the domain's power while a move
between them is in progress. In the rail build the four clusters of a rail
share its level.

The full-activity power of one core at frequency P-state ``q``, the voltage
of P-state ``r`` and guardband level ``G`` is

.. code-block:: text

   vsq_G[r]   = vsq[r]            when G = 0
                i_gb_vsq[G][r]    when G = 1 to 3
   P(q, r, G) = (pcoef[q] * vsq_G[r]) >> 16               16 bits, truncated

Every price below is taken at the guardband level of the domain it belongs
to, and the formulas write ``P(q, r)`` for ``P(q, r, G_k)``. You calibrate the rows
of levels 1 to 3 for the codes that the regulators are actually sent,
saturation at code 255 included. Nothing requires a higher level to be
dearer, and every row is used as written.

Each present domain is quantized at its own voltage and guardband level.
``q_k`` is the highest ``q`` from 0 to 15 with ``n_k * P(q, q) <= a_k``, and
0 when no ``q`` fits. The tables need not be monotonic, since every ``q`` is
compared. Gated domains get ``q_k = 0``.

Effective budget
~~~~~~~~~~~~~~~~

The budget that the rest of the run must fit is ``E = B`` when the floor
limit is clear and ``E = F`` when it is set. In the second case the
allocations are the floors and their total is ``F``, so the lowering below
still brings the rail-priced power down to the floor sum.

Rail pricing and lowering (rail build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The four clusters of rail ``g`` (clusters ``4g`` to ``4g+3``) share one
voltage, the highest that any present cluster of the rail needs, so
quantizing a cluster at its own voltage under-reads its power when a sibling
runs faster. In the rail build every price after quantization is taken at
the rail voltage and the rail's guardband level ``G_g``:

.. code-block:: text

   r_g = max(q_j) over the present clusters j of rail g, 0 if none
   C_g = sum of n_j * P(q_j, r_g, G_g) over the present clusters j of rail g
   T   = C_0 + C_1 + C_2 + C_3                           22 bits

The P-states are then lowered in up to 15 rounds. Each round is

.. code-block:: text

   M = max(q_k) over the present clusters, 0 if none
   if T > E and M > 0:
       q_k = q_k - 1 for every present cluster with q_k == M
       recompute r_g, C_g and T

Each effective round lowers ``M`` by one, so 15 rounds always reach a state
with ``T <= E`` or with every present cluster at P0. The lowering stops at
the first state that fits, and it removes the highest P-states of all rails
together, which pulls down exactly those rail voltages that the fast
clusters set. The ivr build has no coupling between domains and no
lowering. Its total is ``T = sum of n_k * P(q_k, q_k)``.

Remainder promotion
~~~~~~~~~~~~~~~~~~~

When the floor limit is set, or in manual mode, nothing is promoted.
Otherwise the remainder is ``R = E - T`` (signed), and when ``R < 0`` (which
needs a present domain that sits at P0 with a P0 price above its allocation)
nothing is promoted.

The rotation pointer ``p`` counts runs modulo ``NA``. It is 0 after reset,
the run that starts in ``t0`` uses the value held in ``t0``, and it advances
by one after every run, manual runs included. With one grant an epoch it
therefore advances once an epoch. Domains are ordered by their position
``pos(k) = (k - p) mod NA``, so domain ``p`` comes first and the order wraps.

The effective ceiling of a domain is ``max(floor_mw[k], ceil_mw[k])``, in
line with the water level.

In the ivr build a domain is a candidate when it is present, ``q_k < 15`` and
``n_k * P(q_k+1, q_k+1)`` is at most its effective ceiling. Its increment is

.. code-block:: text

   inc_k = max(0, n_k * P(q_k+1, q_k+1) - n_k * P(q_k, q_k))

In the rail build the increments of the clusters of one rail depend on each
other through the rail voltage. Because promotion takes a prefix of the
candidates (below), every candidate ahead of a promoted one is promoted too,
so each increment is priced with the candidates of its own rail that come
before it already promoted. Rail ``g`` walks its four clusters in order of
``pos``, which is ``4g, 4g+1, 4g+2, 4g+3`` rotated to start at ``p`` when
``p`` lies in rail ``g``, and ascending otherwise:

.. code-block:: text

   s_j = q_j for the four clusters of rail g (after lowering)
   r = max(s_j) over the present clusters j of rail g, 0 if none
   cost = C_g (after lowering)
   for k in the four clusters in pos order:
       if present(k) and s_k < 15:
           s' = s with s'_k = s_k + 1
           r' = max(s'_j) over the present clusters j of rail g
           cost' = sum of n_j * P(s'_j, r') over the present clusters j
           own_fits = n_k * P(s_k + 1, r') <= effective ceiling of k
           rail_fits = (r' == r) or, for every present cluster j of rail g,
                       n_j * P(s'_j, r') <= effective ceiling of j
           if own_fits and rail_fits:
               candidate(k) = 1
               inc_k = max(0, cost' - cost)
               s = s', r = r', cost = cost'
               continue
       candidate(k) = 0, inc_k = 0

A promotion that raises the rail voltage is thereby charged with the whole
rail's rise, and a later cluster of the same rail is charged at the raised
voltage.

A trial raises the rail when ``r'`` is above ``r``, which is the case
exactly when ``s_k`` equals ``r``. Such a trial is accepted only when every
present cluster of the rail, the trial cluster included, is priced at
``r'`` at or below its own effective ceiling. Every comparison accepts
equality, and both conditions must hold, so the order in which they are
evaluated does not change the result. A trial that leaves ``r`` unchanged
leaves the prices of the other clusters unchanged, and only the trial
cluster is compared. This holds even when another cluster of the rail
already sits above its ceiling at ``r``, which quantization at the own
voltage and the lowering can leave behind, because the prices after
lowering are not compared with the ceilings.

A refused trial makes ``k`` a non-candidate with increment 0 and leaves
``s``, ``r`` and ``cost`` unchanged, so the next cluster of the walk is
tried against the same state. The four rails are walked independently.
Because the clusters promoted on a rail are a prefix of its candidates, the
state after the last promoted cluster is the final state of the rail, so a
promotion never puts a cluster above its ceiling that was at or below it
before the promotion.

In both builds a candidate ``k`` is promoted when the sum of the increments
of the candidates at positions up to and including ``pos(k)`` is at most
``R``. The increments are never negative, so this takes the longest prefix
of candidates that fits and stops at the first that does not. Non-candidates
neither stop the promotion nor take a share of ``R``. The target is

.. code-block:: text

   target_k = q_k + promoted_k          present domains
   target_k = 0                         gated domains

The rail-priced total of the targets is then at most ``E``, and the ivr total
at most ``E``, whenever ``R >= 0``.

Manual mode
~~~~~~~~~~~

When ``i_cfg.manual`` is set, ``target_k = manual_target[k]`` for present
domains and 0 for gated ones. The water level, quantization, lowering and
promotion results are not used. ``o_floor_sum`` and ``o_floor_limit`` are
produced as above, ``o_valid`` comes at the same cycle and the pointer
advances.

Lanes and phases
~~~~~~~~~~~~~~~~

The allocator holds one datapath per lane, not per domain. A lane takes one
domain a cycle, and lane ``i`` of beat ``b`` takes domain ``b * LANES + i``,
so a beat reads and writes one aligned row of the per-domain arrays. A pass
over all domains takes ``ceil(NA / LANES)`` beats plus its pipeline depth.
The lane count of each phase is fixed per build. Every phase runs the same
number of cycles for every data value and pointer, and the results are those
of the algorithm above whatever the lane count.

.. list-table:: Lanes and cycles per phase
   :header-rows: 1

   * - Phase
     - rail lanes
     - rail cycles
     - ivr lanes
     - ivr cycles
   * - Level search (floor sum, 24 trial bits, final level), from ``t0``
     - 16
     - 128
     - 16
     - 232
   * - Price table ``P(q, q, G)``, four rows on one shared multiplier, from
       ``t0``
     - 1
     - 67
     - 1
     - 67
   * - Quantization and own-voltage pricing
     - 4
     - 4
     - 8
     - 40
   * - Lowering rounds on the rail pricing
     - 16
     - 96
     - 
     - 
   * - Per-rail promotion walks, all rails together
     - 16
     - 20
     - 
     - 
   * - Remainder promotion
     - 4
     - 7
     - 16
     - 8
   * - Pricing of the promoted targets for the total check
     - 16
     - 6
     - 8
     - 36

The level search makes its 26 passes one after the other from ``t0 + 1``,
the floor pass, the 24 trial-bit passes and the final pass, and no two passes
overlap. Each of the first 25 takes 5 cycles in the rail build (one beat) and
9 in the ivr build (4 beats). The final pass only writes the allocations at
the level found and sums nothing, so it takes 3 and 7 cycles and the search
ends in ``t0 + 128`` and ``t0 + 232``.

The price table computes 64 prices ``P(q, q, G)``, one a cycle, and is ready
in ``t0 + 67``, well before the level search ends. It holds four rows of 16
prices. In the ivr build row ``G`` is guardband level ``G``. In the rail
build row ``g`` is rail ``g`` at its guardband level ``G_g``, and the
quantization beat of rail ``g`` reads that row, because one beat of four
lanes is exactly one rail. The rail pricing reads each rail's voltage term
from the ``vsq`` row of the rail's guardband level.

In the ivr build the lanes of one beat belong to different voltage domains,
so the quantization and the check pricing make one pass over all rows for
each guardband level, 0 to 3 in order, and a lane acts only on a domain at
the pass level. The other domains of the row are left as they are, and they add
nothing to the sum of that pass. A quantization pass takes 9 cycles for its
8 beats, because each row is priced a beat after it is quantized. The four
passes and the 4 cycles that drain the sum take 40 cycles, and the check
pricing takes its 32 beats and the same drain.

The publish takes one cycle to start the remainder promotion, so that phase
and the pricing after it begin one cycle after the phase before them ends.
The last phase ends in cycle ``t0 + 262`` in the rail build and ``t0 + 317``
in the ivr build, and the run then waits for the publish cycle ``t0 + 320``
with 58 and 3 cycles in hand.

The promotion visits the rows from the one that holds ``p``. In the first
beat the lanes below ``p mod LANES`` are masked, the other rows follow in
ascending order with wrap, and a last beat repeats the first row with the
lanes from ``p mod LANES`` up masked. That is ``ceil(NA / LANES) + 1`` beats
for every ``p``. The running sum of increments is carried from beat to
beat, so the prefix of any lane is the sum over every earlier position in
``pos`` order, as in the algorithm above.

DVFS sequencer
--------------

The DVFS sequencer moves every frequency domain to the P-state target that
the allocator gives it, and moves the voltage of every regulator so that no
PLL ever runs faster than the voltage-frequency (VF) table allows for the
voltage its regulator is known to hold. Each regulator and each PLL has its
own machine, and all of them run in parallel. ``lat_dvfs_rail`` serves 4
regulators (one per rail) and 16 PLLs (one per cluster), ``lat_dvfs_ivr`` 64
regulators and 64 PLLs (one of each per core). Frequency domain ``f`` sits on
regulator ``f / F_PER_V`` (``F_PER_V`` is 4 in the rail build, 1 in ivr).

Every machine uses the same timed four-phase handshake engine for its port,
so the handshake rules below apply to regulators and PLLs alike, with
``vreg_timeout`` for regulators and ``pll_timeout`` for PLLs.

Each regulator also carries the guardband level of its voltage domain. A
voltage move takes an index and a level, and its code is the guardband code
of the two (see Voltage-guardband adaptation). The safe bounds stay in
P-state index space, because the guardband only raises a code above the
table voltage of its index.

Ports
~~~~~

The two modules have the same ports. ``NV`` and ``NF`` are the build
constants.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``dvfs_cfg_t``
     - Enable, VF table, boot P-state, timeouts and request gap (direct class)
   * - ``i_epoch_start``, ``i_epoch_cycle``
     - in
     - 1, 10
     - Epoch strobe (epoch cycle 0) and epoch cycle from the timebase
   * - ``i_vreg_err_clr``, ``i_pll_err_clr``
     - in
     - NV, NF
     - One-cycle clear of a domain's error flag
   * - ``i_target_valid``, ``i_target``
     - in
     - 1, NF x 4
     - P-state target per frequency domain, loaded when valid is high
   * - ``i_gb_level``
     - in
     - NV x 2
     - Guardband level per voltage domain (``o_dom_level`` of the guardband
       unit), loaded with the targets
   * - ``i_gb_step``
     - in
     - 5
     - ``GB_STEP``, voltage codes per level
   * - ``o_vreg_req``, ``o_vreg_code``
     - out
     - NV, NV x 8
     - Regulator request and voltage code
   * - ``i_vreg_ack``
     - in
     - NV
     - Regulator acknowledge after the two-flop synchronizer
   * - ``o_pll_req``, ``o_pll_code``
     - out
     - NF, NF x 8
     - PLL request and frequency code
   * - ``i_pll_ack``
     - in
     - NF
     - PLL lock acknowledge after the two-flop synchronizer
   * - ``o_ps_req``, ``o_ps_cmd``, ``i_ps_gnt``
     - out, out, in
     - NF, NF x ``ps_cmd_t``, NF
     - P-state command per frequency domain into the throttle tree arbiter
   * - ``o_vrep``
     - out
     - NV x ``vrep_t``
     - Voltage report of the epoch that ended, for the estimator
   * - ``o_vidx``, ``o_fidx``
     - out
     - NV x 4, NF x 4
     - Acknowledged voltage index per regulator, locked P-state per PLL
   * - ``o_vlevel``
     - out
     - NV x 2
     - Acknowledged guardband level per regulator
   * - ``o_vreg_err``, ``o_pll_err``
     - out
     - NV, NF
     - Domain error flags
   * - ``o_busy``
     - out
     - 1
     - High while any handshake engine is active or any P-state command waits
   * - ``o_ack_unexpected``
     - out
     - 1
     - One-cycle pulse for an acknowledge that no request explains

In this section an acknowledge is the synchronized level that the sequencer
sees. An acknowledge that is high at the device port in cycle ``p`` (and
meets the synchronizer's setup time) is seen in cycle ``p+2``. Every output
is decoded from registers, so no output depends on an input in the same
cycle.

Device rules
~~~~~~~~~~~~

A regulator or PLL connected to the sequencer must follow these rules.

* The code is valid while the request is high and never changes in that
  time. The device samples it in any cycle in which the request is high.
* The device raises its acknowledge only while the request is high, and only
  once it has reached the code: a regulator when its output is at the
  requested voltage, a PLL when it has locked at the requested frequency. It
  keeps the acknowledge high until the request falls.
* While a regulator moves, its output stays between the old and the requested
  voltage. While a PLL relocks, its output frequency never exceeds the higher
  of the old and the requested frequency.
* After the request falls, the device drops its acknowledge within 256 cycles
  (the abort time) and keeps it low until the request rises again. A request
  that falls before it was acknowledged is abandoned. The device stops its
  move within the abort time and may be left anywhere between the old and the
  requested value.
* A reset of the controller drives every request low, and the device treats
  that like any other fall. The code holds through the reset, so a device
  that still sees the request high samples the code of that request.
* At reset release a PLL may run at any frequency. A regulator holds at least
  the voltage ``vf[0].vcode``, the lowest voltage of the table, whatever boot
  P-state is written later.

``req_gap`` must be at least 259 cycles (the abort time plus the two
synchronizer cycles plus one), so a late acknowledge of an abandoned request
has always fallen before the next request rises. Its reset value is 300. Each
timeout must cover the device's worst move or lock time plus three cycles,
because an acknowledge that is high at the port in cycle ``p`` is seen in
cycle ``p + 2``, the third cycle counted from ``p``.

Handshake engine
~~~~~~~~~~~~~~~~

Each port has one engine. It holds the code that it was started with and
drives the request. The code has no reset and is loaded only at a start, so
``o_vreg_code`` and ``o_pll_code`` keep the code of the last start while the
request is low and through a reset, until the next start. After power-up the
code is undefined until the first start, so do not compare it with an
expected value before the first request of that port has risen.
``T`` is ``max(timeout, 1)`` and ``G`` is ``max(req_gap, 1)``, both read from
``i_cfg`` in the cycle that uses them.
The end of Gap and the timeout of Low, Rise or Fall come in the first cycle
in which the count of cycles spent in the state, that cycle included, reaches
the value in force in that cycle. A timeout or gap written during a state is
therefore compared with the cycles already spent, and a value at or below them
ends the state in its first cycle in force.

An acknowledge that ends Low, Rise or Fall takes precedence over the timeout.
In the cycle in which the count reaches ``T``, the engine leaves by the
acknowledge rule when the acknowledge has the level that ends the state, and
times out only when it does not. This also holds in the first cycle in which
a lowered timeout is in force.

.. list-table:: Engine states
   :header-rows: 1

   * - State
     - Request
     - Leaves when
   * - Gap
     - low
     - After exactly ``G`` cycles, to Low
   * - Low
     - low
     - In a cycle where the acknowledge is low, to Rise if a request is held
       for retry or start, otherwise to Idle. After ``T`` cycles with the
       acknowledge high, timeout
   * - Idle
     - low
     - In a cycle where its domain starts a request, to Rise if the
       acknowledge is low in that cycle, otherwise to Low with the request
       held
   * - Rise
     - high
     - In a cycle where the acknowledge is high, to Fall (the code is
       acknowledged in that cycle). After ``T`` cycles with the acknowledge
       low, timeout
   * - Fall
     - low
     - In a cycle where the acknowledge is low, to Idle (the handshake is
       complete). After ``T`` cycles with the acknowledge high, timeout
   * - Error
     - low
     - In a cycle where the domain's error clear is high, to Gap

Every transition takes effect at the end of the cycle named, so the state
and the request change in the next cycle. The request is therefore high
exactly in the Rise cycles, rises only in a cycle after an acknowledge was
seen low, and stays high for no more cycles than the largest ``T`` in force
during the Rise. The request is driven directly by a flop, so it never
glitches on its way into the regulator or PLL clock domain. After reset every
engine is in Gap, so each port first keeps its request low for ``G`` cycles
and then waits, under the timeout, for its acknowledge to be low. The first
start after reset therefore comes in cycle ``G + 1`` at the earliest, and no
code changes before cycle ``G + 2``.

A timeout withdraws the request and goes to Gap. The first timeout of a
handshake holds the code for a retry, so after the gap and a low
acknowledge the engine raises the same request again. A second timeout goes
to Error and drops the held request. The count of timeouts returns to zero
whenever the engine enters Idle and when the error is cleared. A timeout in
the Low phase that follows reset or a clear counts in the same way, so an
acknowledge that stays high through two gaps puts the domain in error with
no request having been raised. A retry after a timeout in Fall raises the
request again with the same code, and its acknowledge acknowledges the code
a second time.

With ``T`` and ``G`` constant, a request is acknowledged or withdrawn within
``T`` cycles of rising, and a started handshake is back in Idle or Error
within ``6T + G`` cycles. No unbroken stretch of cycles in which the engine is
in Gap, Low, Rise or Fall lasts more than ``6T + 2G`` cycles.

The error flag (``o_vreg_err``, ``o_pll_err``) is high exactly in the Error
cycles. A clear in a cycle in which the engine is not in Error has no
effect, even when the engine enters Error at the end of that cycle.

An unexpected acknowledge is an acknowledge seen high in Idle. The engine
flags it once for each high level of the acknowledge (the level is flagged
again only after the acknowledge has been seen low in any state), and
``o_ack_unexpected`` is high in the next cycle. ``o_ack_unexpected`` is the
OR over all engines of both kinds. An acknowledge seen high in Gap, Low, Fall
or Error is never unexpected. The next request of that engine waits in Low
for the acknowledge to fall, under the timeout.

Safe bounds
~~~~~~~~~~~

Each regulator ``d`` keeps a voltage low bound ``vlb[d]``, a P-state index,
and a pending code ``pend[d]``, a frequency code. Each PLL ``f`` keeps a
frequency high bound ``fhb[f]``, a frequency code. The ceiling of regulator
``d`` is the lower of ``vf[vlb[d]].fcode`` and ``pend[d]``.

.. list-table::
   :header-rows: 1

   * - Event
     - Voltage low bound
     - Pending code
     - Frequency high bound
   * - Reset
     - 0
     - 0xFF
     - 0xFF
   * - Request started to index ``q``
     - ``min(vlb, q)``
     - ``min(ceiling, vf[q].fcode)``
     - ``max(fhb, vf[q].fcode)``
   * - Code acknowledged (index ``q``)
     - ``q``
     - 0xFF
     - ``vf[q].fcode`` of the request
   * - Timeout, error, clear
     - unchanged
     - unchanged
     - unchanged

The code of a request is latched when it starts (the guardband code of the
move for a regulator, see Guardband level, and ``vf[q].fcode`` for a PLL,
read in that cycle), and the pending code takes the ceiling and
``vf[q].fcode`` of that cycle. The pending code therefore holds the
lowest frequency of the acknowledged voltage and of every voltage requested
since. A bound that was widened by a request is tightened only when a code is
acknowledged, so a withdrawn or abandoned request keeps counting until a
later handshake completes. The acknowledged voltage index
``o_vidx[d]`` becomes ``q`` and the locked P-state ``o_fidx[f]`` becomes
``q`` in the cycle after the acknowledge. Both reset to 0. ``o_vidx`` does
not limit any start, and the low bound does.

Domain modes
~~~~~~~~~~~~

A regulator and a PLL are each in one of three modes.

* Boot, from reset until the first acknowledge or the first error.
* Fresh, from an error until the first acknowledge after the clear.
* Normal, otherwise. A regulator in normal mode has a known voltage and a PLL
  in normal mode a known frequency.

The target ``T[f]`` of PLL ``f`` is ``i_target[f]`` as loaded in the last
cycle with ``i_target_valid`` high. Until the first such cycle after reset,
``T[f]`` is ``boot_pstate``. A loaded target is used from the next cycle.
In the full design ``i_target_valid`` is the allocator's ``o_valid``, so new
targets are used from epoch cycle 646, and a request that one of them starts
raises ``o_vreg_req`` or ``o_pll_req`` in epoch cycle 647 at the earliest.
The voltage target of regulator ``d`` is the highest ``T[f]`` of its PLLs.
The level target ``LT[d]`` of regulator ``d`` is ``i_gb_level[d]`` as loaded
in the same cycles as the targets, and is used from the next cycle in the
same way. It is 0 until the first load after reset.

Starting a request
~~~~~~~~~~~~~~~~~~

A request starts in a cycle in which ``i_cfg.enable`` is 1, the domain's
engine is Idle, and the conditions below hold. All of them are read from
the registers of that cycle.

.. list-table:: Regulator ``d`` starts a request to index ``q`` when
   :header-rows: 1

   * - Mode
     - ``q``
     - Condition
   * - Boot
     - ``boot_pstate`` if every PLL of ``d`` has ``fhb[f] <=
       vf[boot_pstate].fcode``, otherwise 0
     - Every PLL of ``d`` has left boot mode
   * - Fresh
     - ``vlb[d]``
     - None more
   * - Normal
     - voltage target
     - ``q`` differs from ``o_vidx[d]``, or ``LT[d]`` differs from
       ``o_vlevel[d]``

and in every mode also when every PLL of ``d`` has ``fhb[f] <= vf[q].fcode``
(the request fits) and the regulator is not holding after a change. A
regulator acknowledge seen in cycle ``t`` takes effect in ``t+1`` (see the
voltage report), and it blocks every start of ``d`` up to and including
epoch cycle 1023 of the epoch that contains ``t+1``. A start is possible
again from epoch cycle 0 of the next epoch. An acknowledge seen in epoch
cycle 1023 therefore blocks the whole of the following epoch. Counted by the
cycle in which they take effect, each epoch has at most one change of the
pair (``o_vidx[d]``, ``o_vlevel[d]``). The retry of a handshake in flight is
not a start and is not blocked.

.. list-table:: PLL ``f`` on regulator ``d`` starts a request to index ``q`` when
   :header-rows: 1

   * - Mode
     - ``q``
     - Condition
   * - Boot
     - ``boot_pstate`` if ``vf[boot_pstate].fcode`` is at most the ceiling of
       ``d``, otherwise 0
     - None more
   * - Fresh
     - ``min(T[f], o_fidx[f])``
     - None more
   * - Normal
     - ``T[f]``
     - ``q`` differs from ``o_fidx[f]``, and if ``q > o_fidx[f]`` the
       regulator is in normal mode

and in every mode also when ``vf[q].fcode`` is at most the ceiling of ``d``,
no P-state command of ``f`` is waiting and regulator ``d`` does not start a
request in the same cycle. When both want to start in one cycle, the
regulator starts and the PLL waits.

These rules give the ordering. A raise waits until the voltage low bound
allows the new frequency, so the voltage is requested and acknowledged
first. A lowering of frequency starts at once, and the voltage follows only
when every PLL on the regulator fits the lower voltage, one epoch boundary
at a time. No PLL request is ever above the ceiling, the boot request
included. After reset the low bound is 0 and the pending code 0xFF, so the
ceiling is ``vf[0].fcode``, the frequency of the voltage that every
regulator holds at reset release. Each PLL first goes to the boot P-state if
its frequency fits that ceiling and to P-state 0 otherwise, and then its
regulator goes to ``vf[boot_pstate].vcode``. A PLL that booted at P-state 0
is raised by the normal rules once that voltage is acknowledged, to
``boot_pstate`` if no allocator target has been loaded yet. With boot
P-state 0 the boot request always fits. When a PLL runs above
``vf[boot_pstate].fcode``, which happens when the table's frequency falls
from P-state 0 to the boot P-state or when ``boot_pstate`` is written while
the PLLs boot, the regulator requests ``vf[0].vcode`` instead and reaches
``boot_pstate`` by the normal rules. After a clear the fresh handshake never
raises a value: the regulator requests its low bound and the PLL the lower
of its target and its last locked P-state.

When the VF codes do not decrease with the P-state, the pending code is
never below ``vf[vlb[d]].fcode``, so the ceiling is the frequency of the
lowest voltage the regulator may hold. With any other table the pending code
keeps the ceiling at or below the frequency of the acknowledged voltage and of
every voltage requested since. A request that fits lowers the ceiling only to
a code at or above every ``fhb[f]``, and an acknowledge raises it to
``vf[q].fcode``, which is at or above the pending code. A PLL request
therefore never exceeds the ceiling of its regulator, whatever the table. A
table rewrite that breaks the rule given under Enable, busy and errors can
lower the ceiling below a locked PLL, which then runs above it until its
next lock.

Guardband level
~~~~~~~~~~~~~~~

Every regulator start is a move with an index ``q``, given under Starting a
request, and a level ``L``. The code of the move is the guardband code of
``q`` and ``L``, with ``vf`` read in the start cycle and ``i_gb_step`` read
in the cycle before it, because the sequencer multiplies the step by every
level in a register. The write rule of ``GB_STEP`` keeps that cycle out of
every move. The code is loaded into the engine at the start and stays there
through the handshake, its timeout and its retry, and ``o_vreg_code`` keeps
it while the domain is in error and until the next start.

.. list-table:: Level of a move of regulator ``d``
   :header-rows: 1

   * - Mode
     - ``L``
   * - Boot
     - ``LT[d]``
   * - Fresh
     - The level of the last move started, which is the move that ended in
       the error, or 0 if no move has started since reset
   * - Normal
     - ``LT[d]``

In normal mode a move is wanted when the voltage target or the level target
differs from the acknowledged pair. A level change alone therefore starts a
move to the same index, which only raises or lowers the code. Such a move
always fits, because its index and the ceiling do not change. A level
change and a P-state change that load together make one move with the new
index and level. With ``i_gb_step`` at 0 a level-only move requests the
table code again and is still made, so ``o_vlevel`` follows the level. A
change of ``GB_STEP`` alone starts no move, and the new step enters the code
of the next move.

When the regulator acknowledges a move, ``o_vlevel[d]`` takes its level in
the next cycle, together with ``o_vidx[d]``. ``o_vlevel`` resets to 0. The
hold after an acknowledge until the end of its epoch applies to every move,
a level-only move included.

In the full design the levels decided at an epoch boundary load with the
allocator's targets in epoch cycle 645. A regulator that wants a move that
fits, and that is idle, not holding after a change and not in error, then
starts the move in epoch cycle 646, and its request rises in epoch cycle
647. A new level never changes a
move that has already started.

.. list-table:: Level target changed while regulator ``d`` is busy
   :header-rows: 1

   * - State of ``d``
     - Outcome
   * - Move in flight (Rise, Fall or the Low phase after its start)
     - The move keeps its code and, when acknowledged, sets its own level.
       The new level starts a move after the hold, from epoch cycle 0 of the
       next epoch at the earliest
   * - Retry after a first timeout (Gap, Low or Rise)
     - The retry raises the same code. An acknowledge sets the level of the
       move, and a second timeout puts the domain in error
   * - Error
     - Nothing starts. After the clear, the fresh move goes to ``vlb[d]`` at
       the level of the failed move. Once it is acknowledged the domain is in
       normal mode and moves to the voltage target at ``LT[d]`` after the hold

Cycle timing
~~~~~~~~~~~~

A decision in cycle ``t`` uses the registers of cycle ``t`` and shows at the
ports in ``t+1``. The common paths are these.

.. list-table::
   :header-rows: 1

   * - Event in cycle ``t``
     - Result
   * - ``i_target_valid`` high
     - New target and level target used from ``t+1``, so a request can rise
       in ``t+2``
   * - A request starts with the acknowledge low
     - Request high and code valid from ``t+1``
   * - Regulator acknowledge seen
     - ``o_vidx``, ``o_vlevel`` and the ceiling change in ``t+1``, request low
       in ``t+1``, a
       PLL raise that this allows starts in ``t+1`` and rises in ``t+2``
   * - PLL acknowledge seen
     - ``o_fidx`` changes and ``o_ps_req`` rises in ``t+1``, request low in
       ``t+1``
   * - Acknowledge seen low in Fall
     - Engine Idle in ``t+1``, so its next request can rise in ``t+2``
   * - ``i_ps_gnt`` high
     - ``o_ps_req`` low in ``t+1``, and the next PLL request can start in
       ``t+1``
   * - Second timeout
     - Request low and error flag high in ``t+1``
   * - Error clear with the flag high
     - Flag low in ``t+1``, Gap from ``t+1``

P-state commands
~~~~~~~~~~~~~~~~

When a PLL acknowledges index ``q`` in cycle ``t``, ``o_ps_req[f]`` is high
from ``t+1`` and holds until the cycle after ``i_ps_gnt[f]`` is high. The
command is ``{valid 1, PS_MODE_CLUSTER, dest {f, 2'b00}, group_mask 0,
pstate q}`` in the rail build and ``{valid 1, PS_MODE_CORE, dest f,
group_mask 0, pstate q}`` in the ivr build. ``o_ps_cmd[f]`` is all zero while
``o_ps_req[f]`` is low. A second acknowledge (a retry) seen while the command
still waits for its grant leaves that command in place, so one command is
sent. A second acknowledge (a retry) in the grant cycle
keeps the request high with its index.

Voltage report
~~~~~~~~~~~~~~

``o_vrep[d]`` is loaded at the end of every cycle with epoch cycle 0 and
holds until the next one. It describes the epoch that has just ended.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``old_idx``
     - ``o_vidx[d]`` in epoch cycle 0 of the ended epoch
   * - ``new_idx``
     - ``o_vidx[d]`` in epoch cycle 1023 of the ended epoch
   * - ``old_level``
     - ``o_vlevel[d]`` in epoch cycle 0 of the ended epoch
   * - ``new_level``
     - ``o_vlevel[d]`` in epoch cycle 1023 of the ended epoch
   * - ``n_old``
     - The first epoch cycle ``k`` from 1 to 1023 of the ended epoch in which
       the pair (``o_vidx[d]``, ``o_vlevel[d]``) differs from its value in
       cycle ``k-1``, or 1024 if there is none. It is the number of cycles
       at the old pair
   * - ``vcode``
     - The last acknowledged voltage code of ``d`` in epoch cycle 1023 of
       the ended epoch, guardband included, or ``vf[0].vcode`` of that cycle
       if none was acknowledged since reset

An acknowledge seen in cycle ``t`` takes effect in ``t+1``, three cycles
after the acknowledge was first high at the device port. A change that takes
effect in epoch cycle 0 belongs to the epoch that it starts. An
acknowledge that leaves the pair as it was (a recovery to the same index and
level, for example) is not a change for ``n_old``. The report loaded in the first cycle after reset
is ``{0, 0, 0, 0, 1024, 0}`` (the ended "epoch" is the reset), and it is
also the reset value.

Enable, busy and errors
~~~~~~~~~~~~~~~~~~~~~~~

When ``i_cfg.enable`` is 0 no request starts. Handshakes in flight,
including their retries, complete, and waiting P-state commands are sent.
``o_busy`` is high while any engine is in Gap, Low, Rise or Fall, or any
``o_ps_req`` is high. It is therefore high for the first ``G + 1`` cycles
after reset when the acknowledges are low, that is in cycles 0 to ``G``.
The register block refuses VF table writes under the conditions given in
Refused transfers, so a table change never meets a handshake in flight.
Bounds and pending codes are indices and codes and survive a table change, so
rewrite the table only while every domain holds values that are safe under
both tables.

A domain in error keeps its bounds, so a regulator in error still limits the
PLLs on it, and a PLL in error still blocks a lowering of its regulator.
A PLL that fails in boot mode leaves its high bound at 0xFF, so its
regulator stays in boot mode until that PLL has been cleared and has locked.

Registers
---------

Firmware sees Latina-PMC as an APB4 slave with a 14-bit byte address and
32-bit data. The map of 0x0000 to 0x0FFF holds the registers of the
controller. Each later feature takes its own 1 KB page from 0x1000, the
early droop warning the page at 0x1000 to 0x13FF and the voltage-guardband
adaptation the page at 0x1400 to 0x17FF. Every address outside these, 0x1800
to 0x3FFF included, is unmapped. Every register is one 32-bit word at a word-aligned address, and
``i_paddr[1:0]`` is ignored. The register header (``lat_pmc_regs.h``) gives
every address, reset value, access type, commit class and field of this map in
machine-readable form, and it is the reference when you script against the
block.

APB transfers
~~~~~~~~~~~~~

The slave inserts no wait states outside reset. A transfer is a setup phase
(``i_psel`` high, ``i_penable`` low) followed by an access phase (``i_psel``
and ``i_penable`` high), each one cycle long.

* ``o_pready`` is ``i_psel & i_penable & i_rst_n``. It is high in every access
  phase outside reset.
* A read returns the register contents as they stand in the setup-phase cycle
  (the values loaded at the rising edge that starts that cycle). The data is
  held on ``o_prdata`` for the whole access phase. ``o_prdata`` is zero
  outside a read access phase and in an access phase that answers
  ``PSLVERR``.
* A write completes at the rising edge that ends its access phase. A read
  whose setup phase is the next cycle returns the new value, and a direct
  setting (see below) reaches its unit in that cycle.
* ``PSTRB`` is honoured on writes. A byte lane whose strobe is low keeps its
  value. For a shadowed register the lanes merge into the shadow copy, not the
  active copy. ``PSTRB`` is ignored on reads and by a WC register.
* Bits that a register does not implement read as zero and ignore writes.
* A transfer whose setup phase is outside reset and whose access phase falls
  in a reset cycle does not complete there, because ``o_pready`` is low. A
  master that is reset with the block drops the transfer. A write dropped this
  way changes nothing, and after a dropped ``DRP_EVENT_LOG`` read the log is
  empty, because the reset empties it.
* An access phase in cycle 0 answers ``PSLVERR`` and changes nothing, because
  no setup phase outside reset comes before it. This holds when its setup
  phase fell in a reset cycle and when the master held ``i_psel`` and
  ``i_penable`` high from a reset cycle into cycle 0. A transfer whose setup
  phase is cycle 0 is served normally.

``o_pslverr`` is driven in the access phase only, and only for the
conditions below. An access that answers ``PSLVERR`` changes no state at
all (no shadow, active copy, pending flag, status bit, holding register or
clear strobe).

.. list-table:: Refused transfers
   :header-rows: 1

   * - Condition
     - Read
     - Write
   * - Address unmapped or reserved (including per-domain entries beyond the
       build's domain count, the unlisted words of the warning and guardband
       pages and every address from 0x1800 up)
     - ``PSLVERR``
     - ``PSLVERR``
   * - ``i_pprot[0]`` low (unprivileged)
     - served
     - ``PSLVERR``
   * - Register is read-only (access RO)
     - served
     - ``PSLVERR``
   * - ``DVFS_VF`` or ``GB_STEP`` while, in the access phase,
       ``DVFS_CTRL.ENABLE`` is 1, the DVFS sequencer's ``o_busy``
       (``DVFS_STATUS`` bit 0) is high, or any regulator or PLL domain error
       flag is set
     - served
     - ``PSLVERR``
   * - Shadow register of a commit group whose pending flag is set in the
       access phase
     - served
     - ``PSLVERR``
   * - ``WIN_SHORT_LEN`` or ``WIN_LONG_LEN`` whose value after the strobe merge
       would be zero
     - served
     - ``PSLVERR``
   * - Register of a group whose ``LOCK`` bit is set in the access phase,
       including ``LIM_COMMIT`` while ``LOCK.LIM`` is set
     - served
     - ``PSLVERR``
   * - No setup phase outside reset in the cycle before the access phase
     - ``PSLVERR``
     - ``PSLVERR``

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RW
     - Returns the register. For a shadowed register, returns the active copy
     - Loads the register (or its shadow copy)
   * - RO
     - Returns the value
     - ``PSLVERR``
   * - W1C
     - Returns the sticky bits
     - A 1 in a strobed byte lane clears that bit, a 0 leaves it
   * - WO
     - Returns zero with no error
     - Performs the action
   * - W1S
     - Returns the bits
     - A 1 in a strobed byte lane sets that bit, a 0 leaves it. Only a reset
       clears it
   * - WC
     - Returns the value
     - Any write clears the register, whatever its data and ``PSTRB``

Two reads change state. A served read of ``DRP_EVENT_LOG`` pops an entry (see
Droop event log), and a read of the low word of a 64-bit value loads that
value's holding register (see 64-bit values). A script that reads every
register must allow for both. The register header marks these registers
with a ``READ_EFFECT`` macro.

Where a unit event sets a W1C bit in the same cycle as a write clears it, the
set wins and the bit reads 1 afterwards.

Commit classes
~~~~~~~~~~~~~~

Every writable setting belongs to one class, shown in the register tables.
``LIM_COMMIT``, the W1C words, ``DRP_EVENT_DROPPED``, the warning counters
and the guardband counters are actions rather than settings and have no
class. They act at the rising edge that ends the access phase.

.. list-table::
   :header-rows: 1

   * - Class
     - Registers
     - Takes effect
   * - Direct
     - Droop, early droop warning, current and thermal limiter, DVFS control
       and VF table, guardband settings and ``GB_STEP``, interrupt enable,
       ``LOCK``
     - At the rising edge that ends the access phase
   * - Epoch
     - ``LIM_FAST_MW``, ``LIM_ENABLE``, ``CAP_*``, ``EST_*``, ``ALLOC_*``
       settings and tables, ``GB_EST_SCALE`` and ``ALLOC_VSQ_GB``
     - Epoch boundary after a commit
   * - Short
     - ``LIM_SHORT_MW``, ``AVG_SHORT_SHIFT``, ``WIN_SHORT_LEN``
     - Short-window boundary after a commit
   * - Long
     - ``LIM_LONG_MW``, ``AVG_LONG_SHIFT``, ``WIN_LONG_LEN``
     - Long-window boundary after a commit

A setting of the epoch, short or long class has a shadow copy and an active
copy, both reset to the value in the tables. A write loads the shadow copy
only. A read returns the active copy, which is the value the units use.

The guardband settings (``GB_CTRL`` to ``GB_MAX``) are direct and have no
shadow. A write reaches the guardband unit at the rising edge that ends its
access phase, and a read returns it from the next cycle, but the unit uses
it from its next boundary (see Voltage-guardband adaptation). ``GB_STEP``
reaches the DVFS sequencer at the same edge.

Writing ``LIM_COMMIT`` with bit 0 set (and ``i_pstrb[0]`` high) sets the
pending flags of all three groups (``LIM_PENDING`` bits 0 to 2) at the rising
edge that ends its access phase. A group applies when its boundary strobe
from the timebase (``o_epoch_start``, ``o_short_boundary`` or
``o_long_boundary``) is high in a cycle in which its pending flag is already
set. At the rising edge that ends that boundary cycle every shadow copy of the
group is loaded into its active copy and the pending flag clears. Units and
reads see the new active values from the cycle after the boundary.

These rules follow:

* A ``LIM_COMMIT`` write whose access phase is a boundary cycle of a group
  that is not pending sets the flag at the end of that cycle, so the group
  applies at its following boundary, never at this one.
* If a group is already pending, a ``LIM_COMMIT`` write leaves it pending and
  has no other effect. When that write falls in the group's boundary cycle,
  the group applies and its flag clears, and the write does not set it again.
* While a group is pending, a write to any of its shadow registers answers
  ``PSLVERR`` and changes nothing, so what applies is exactly the set that was
  committed. Writes to the other groups are not affected.
* A shadow write with no ``LIM_COMMIT`` never reaches the active copy.
* ``GB_EST_SCALE`` and ``ALLOC_VSQ_GB`` belong to the epoch group, so they
  load at the same boundary as the estimator and allocator tables that they
  extend, and a write to them while the group is pending is refused.
* The short and long lengths that apply at a boundary set the distance to the
  next boundary of that window (see the timebase section).

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` holds one sticky bit per source. A source sets its bit at the
rising edge that ends the cycle in which the event is seen. ``IRQ_ENABLE``
selects the bits that drive ``o_irq``. ``o_irq`` comes from a flop and equals
the OR of ``IRQ_STATUS & IRQ_ENABLE`` as both read in the same cycle, so it
rises in the cycle after the event and falls in the cycle after the
clearing write or the disabling write completes. The last column of the
table gives the first cycle in which a read (by its setup phase) returns the
bit set, which is also the cycle in which ``o_irq`` can rise.

.. list-table:: IRQ_STATUS and IRQ_ENABLE bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
     - Reads 1 from
   * - 0
     - ``TLM_MISSING``
     - Any bit of the telemetry tree's missing-beat pulse is high
     - Slot cycle ``e`` of the missing beat plus 2
   * - 1
     - ``TLM_OOS``
     - Any bit of the telemetry tree's out-of-slot pulse is high
     - Cycle ``e`` of the out-of-slot valid plus 2
   * - 2
     - ``CAP_SAT_HI``
     - The capping controller's valid pulse is high with its high saturation
       flag high
     - ``A + 33`` (epoch cycle 326)
   * - 3
     - ``CAP_SAT_LO``
     - The capping controller's valid pulse is high with its low saturation
       flag high
     - ``A + 33`` (epoch cycle 326)
   * - 4
     - ``FLOOR_LIMIT``
     - The allocator's valid pulse is high with its floor-limit flag high
     - ``t0 + 321`` (epoch cycle 646)
   * - 5
     - ``DVFS_ERR``
     - Any regulator or PLL domain error flag rises (high now, low in the
       previous cycle, low before cycle 0)
     - The cycle after the flag rises
   * - 6
     - ``ACK_UNEXPECTED``
     - The DVFS sequencer's unexpected-acknowledge pulse is high
     - The cycle after the pulse, which is port cycle ``p`` plus 4 when the
       acknowledge rises at the port in ``p`` and is seen in Idle
   * - 7
     - ``THERM_OVER``
     - Any cluster's thermal over-limit level rises (low in the previous cycle,
       low before cycle 0)
     - Cycle of the thermal code plus 2, or the access-phase cycle of
       the limit write plus 2
   * - 8
     - ``CUR_TRIP``
     - Any rail-current trip pulse is high
     - Sample cycle ``s`` plus 1
   * - 9
     - ``DRP_CROSS``
     - Any droop crossing pulse is high
     - Sample cycle ``t`` of the crossing plus 3
   * - 10
     - ``EVT_OVERFLOW``
     - At least one droop crossing is dropped from the full event log
     - Crossing cycle ``T`` plus 4
   * - 11
     - ``WARN_TRIP``
     - Any warning trip pulse of the statistics stage (W4) is high
     - Sample cycle ``t`` of the trip plus 5
   * - 12
     - ``GB_MAX_RAISE``
     - The guardband unit's ``o_max_evt`` pulse is high (a raise requested
       at ``GB_MAX``)
     - Boundary cycle ``b`` of the decision plus 2

``TLM_MISSING_LO``/``_HI`` and ``TLM_OOS_LO``/``_HI`` keep a sticky W1C bit
per core (core ``c`` in bit ``c`` of the low word for ``c < 32`` and bit
``c - 32`` of the high word), set by that core's pulse from the telemetry
tree. The words and ``IRQ_STATUS`` bits 0 and 1 are set by the same pulses
but cleared separately. A clear of either ``IRQ_STATUS`` bit leaves both
words as they are, and a clear of word bits leaves the ``IRQ_STATUS`` bits
set, so an interrupt handler must clear both.

64-bit values
~~~~~~~~~~~~~

``TIMEBASE``, ``WIN_SHORT_LAST``, ``WIN_SHORT_NEXT``, ``WIN_LONG_LAST``,
``WIN_LONG_NEXT`` and ``CAP_INTEG`` are read as a low and a high word. A
read of the low word returns bits 31 to 0 and, in the same setup-phase cycle,
copies bits 63 to 32 into that value's own holding register, which is what a
read of the high word returns. Read the low word first. The holding registers
reset to zero. ``CAP_INTEG`` is the 34-bit integrator sign-extended to 64
bits.

Domain errors
~~~~~~~~~~~~~

``DVFS_VREG_ERR_LO``/``_HI`` and ``DVFS_PLL_ERR_LO``/``_HI`` show the DVFS
sequencer's error flag of each voltage and frequency domain (domain ``d`` at
bit ``d`` of the low word for ``d < 32``, else bit ``d - 32`` of the high
word, bits at and above the build's domain count read zero). Writing 1 to a
bit asserts ``o_vreg_err_clr[d]`` or ``o_pll_err_clr[d]`` for exactly one
cycle, the access-phase cycle of the write, and the sequencer clears its flag
at the end of that cycle. A read whose setup phase is the next cycle sees the
bit clear unless the sequencer set it again. What happens when a clear and a
new error meet in one cycle is the DVFS sequencer's rule.

Droop event log
~~~~~~~~~~~~~~~

The event log keeps the last 32 droop crossings that found room, oldest
first, in flops. Each entry holds the 64-bit timebase of the crossing cycle
(the cycle in which the tripping code was on ``i_drp_code``, the same cycle
that the 6-cycle throttle latency is counted from), the cluster number and the
detector code sampled in that cycle. Escalations and current or thermal trips
are not logged.

The log takes the front end's crossing pulses through one flop stage of its
own, so it adds no load beyond that flop to the droop path. The crossings of
a cycle ``T`` are all written together at the rising edge that ends cycle
``T + 3``, which is called their write cycle below. When several clusters
cross in one cycle, their entries are placed in ascending cluster order, so
cluster ``k`` lands at the tail plus the number of lower-numbered clusters
crossing in the same cycle. All entries of one cycle carry the same timestamp.
An entry is visible to a pop, and counted in ``DRP_EVENT_COUNT``, from cycle
``T + 4``.

The free space of a write cycle is 32 minus the entries held at the start of
that cycle. A pop in the same cycle frees its entry for the next cycle only.
When the crossings exceed the free space, the lowest-numbered clusters are
written, up to the free space, and the rest are dropped. Every dropped
crossing adds one to ``DRP_EVENT_DROPPED`` at the end of the write cycle, and
the count saturates at 0xFFFF. A write cycle with at least one drop sets
``IRQ_STATUS.EVT_OVERFLOW`` at its end, so the bit reads 1 and ``o_irq`` can
rise from ``T + 4``.

Reading the log:

* A served read of ``DRP_EVENT_LOG`` whose setup phase finds the log not empty
  pops the oldest entry at the rising edge that ends the setup phase, loads it
  into the event holding register and returns it with bit 31 (``VALID``) set.
* A read that finds the log empty returns zero (``VALID`` low) and changes
  nothing, so the holding register keeps the last popped entry.
* ``DRP_EVENT_TS_LO`` and ``DRP_EVENT_TS_HI`` return the two halves of the
  holding register's timestamp. They do not pop, so read them after
  ``DRP_EVENT_LOG`` and before the next pop.
* ``DRP_EVENT_COUNT`` returns the number of entries held, 0 to 32.
* A write of any value to ``DRP_EVENT_DROPPED`` clears the drop count at the
  rising edge that ends its access phase, whatever its ``PSTRB``. When that
  access phase is a write cycle with drops, they are counted after the clear,
  so the register then reads the drops of that cycle.

A firmware drain loop reads ``DRP_EVENT_LOG`` until ``VALID`` is low, reading
the two timestamp halves after every valid entry.

Reset empties the log and clears the drop count and the holding register. A
crossing in a reset cycle is not logged, and neither is a crossing whose
three following cycles include a reset cycle.

Lock bits
~~~~~~~~~

``LOCK`` has one set-only bit per group of settings. Writing 1 to a bit in a
strobed byte lane sets it at the rising edge that ends the access phase,
writing 0 leaves it as it is, and only a reset clears it. While a bit is set, every write to a register
of its group answers ``PSLVERR`` and changes nothing. Reads of a locked group
are served.

.. list-table:: LOCK bits
   :header-rows: 1

   * - Bit
     - Name
     - Registers it locks
   * - 0
     - ``DRP``
     - ``DRP_THRESH``, ``DRP_FILTER``, ``DRP_SEV_DEPTH``, ``DRP_SCOPE``,
       ``DRP_RELEASE_DWELL``, and the warning settings ``WARN_CTRL``,
       ``WARN_SCOPE``, ``WARN_LEVEL``, ``WARN_SHIFT``, ``WARN_HOLD``,
       ``WARN_BLANK``, ``WARN_WINDOW``, ``WARN_THRESH``
   * - 1
     - ``CT``
     - ``CT_CUR_LIMIT``, ``CT_THERM_LIMIT``, ``CT_TRIP_COUNT``,
       ``CT_RELEASE_COUNT``, ``CT_CUR_LEVEL``
   * - 2
     - ``LIM``
     - ``LIM_FAST_MW``, ``LIM_SHORT_MW``, ``LIM_LONG_MW``, ``LIM_ENABLE``,
       ``WIN_SHORT_LEN``, ``WIN_LONG_LEN``, ``AVG_SHORT_SHIFT``,
       ``AVG_LONG_SHIFT`` and ``LIM_COMMIT``
   * - 3
     - ``CAP``
     - ``CAP_KP``, ``CAP_KI``, ``CAP_MIN_MW``, ``CAP_MAX_MW``, ``CAP_GAIN``
   * - 4
     - ``EST``
     - ``EST_WEIGHT``, ``EST_LEAK``, ``EST_DYN_SCALE``, ``EST_LEAK_SCALE``,
       ``GB_EST_SCALE``
   * - 5
     - ``ALLOC``
     - ``ALLOC_WEIGHT``, ``ALLOC_FLOOR_MW``, ``ALLOC_CEIL_MW``,
       ``ALLOC_PCOEF``, ``ALLOC_VSQ``, ``ALLOC_MANUAL``,
       ``ALLOC_MANUAL_TARGET``, ``ALLOC_VSQ_GB``
   * - 6
     - ``DVFS``
     - ``DVFS_CTRL``, ``DVFS_BOOT_PSTATE``, ``DVFS_VREG_TIMEOUT``,
       ``DVFS_PLL_TIMEOUT``, ``DVFS_REQ_GAP``, ``DVFS_VF``, and the
       guardband settings ``GB_CTRL``, ``GB_PERIOD``, ``GB_HIGH``,
       ``GB_LOW``, ``GB_CALM``, ``GB_SEVERE``, ``GB_MIN``, ``GB_MAX``,
       ``GB_STEP``

Status and W1C registers (``IRQ_STATUS``, ``TLM_MISSING``, ``TLM_OOS``,
``DVFS_VREG_ERR``, ``DVFS_PLL_ERR``), ``IRQ_ENABLE``, ``LOCK`` itself, the
event log, the warning counters (``WARN_COUNT``, ``WARN_HIT``,
``DRP_UNWARNED``) and the guardband counters (``GB_RAISES``, ``GB_LOWERS``)
stay writable while any bit is set.

A lock never stops a commit that was already made. A group that is pending
when its lock is set still applies at its boundary, with the shadow values
written before the lock. ``LOCK.LIM`` refuses later ``LIM_COMMIT`` writes,
but a commit that ``LOCK.LIM`` does not refuse also applies the shadow copies
of a locked ``CAP``, ``EST`` or ``ALLOC`` group as they stood when it was
locked.

APB transfers are serial, so a lock write and a write to its group never meet
in one cycle. A write whose access phase follows the lock write's access
phase sees the lock, and a write that completed before it is kept.

Build identification
~~~~~~~~~~~~~~~~~~~~

``BUILD_ID`` (0x038) is a constant of the build. Firmware reads it to tell
the rail build from the ivr build and one release of the block from the next.
It reads the same from the first cycle after reset, and a write to it answers
``PSLVERR`` like every other RO register.

.. list-table:: BUILD_ID fields
   :header-rows: 1

   * - Bits
     - Field
     - rail
     - ivr
   * - [7:0]
     - ``CORES``, core count
     - 64
     - 64
   * - [15:8]
     - ``FDOMS``, frequency-domain count ``NF``
     - 16
     - 64
   * - [23:16]
     - ``VDOMS``, voltage-domain count ``NV``
     - 4
     - 64
   * - [27:24]
     - ``MINOR``, minor version
     - 1
     - 1
   * - [30:28]
     - ``MAJOR``, major version
     - 1
     - 1
   * - [31]
     - ``VARIANT``, 0 for rail and 1 for ivr
     - 0
     - 1

The word is 0x11041040 in the rail build and 0x91404040 in the ivr build.
Version 1.1 added the early droop warning and its register page to version
1.0.

Register map
~~~~~~~~~~~~

Addresses are byte addresses. An array register ``NAME(i)`` has entry ``i``
at ``base + 4i``. A per-domain array has ``NA``, ``NV`` or ``NF`` entries as
the build gives (16, 4 or 16 in the rail build and 64 in the ivr build), and
the addresses above the last entry up to the end of the region are unmapped.
Every address not listed is unmapped. A table value is in the low bits of
its word.

.. list-table:: Control and status
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - --
     - 0x4C415401
     - Block identifier
   * - 0x004
     - ``LIM_COMMIT``
     - WO
     - --
     - 0
     - [0] commit all three groups
   * - 0x008
     - ``LIM_PENDING``
     - RO
     - --
     - 0
     - [0] epoch, [1] short, [2] long group pending
   * - 0x00C
     - ``LOCK``
     - W1S
     - Direct
     - 0
     - [6:0] set-only lock bits, see Lock bits
   * - 0x010, 0x014
     - ``TIMEBASE_LO``, ``TIMEBASE_HI``
     - RO
     - --
     - 0
     - 64-bit timebase, the high word from the holding register
   * - 0x018, 0x01C
     - ``WIN_SHORT_LAST_LO``, ``_HI``
     - RO
     - --
     - 0
     - Cycle of the last short-window boundary
   * - 0x020, 0x024
     - ``WIN_SHORT_NEXT_LO``, ``_HI``
     - RO
     - --
     - 0x1000, 0
     - Cycle of the next short-window boundary
   * - 0x028, 0x02C
     - ``WIN_LONG_LAST_LO``, ``_HI``
     - RO
     - --
     - 0
     - Cycle of the last long-window boundary
   * - 0x030, 0x034
     - ``WIN_LONG_NEXT_LO``, ``_HI``
     - RO
     - --
     - 0x4000, 0
     - Cycle of the next long-window boundary
   * - 0x038
     - ``BUILD_ID``
     - RO
     - --
     - 0x11041040 (rail), 0x91404040 (ivr)
     - Build, version and domain counts, see Build identification
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - --
     - 0
     - [12:0] interrupt sources
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - Direct
     - 0
     - [12:0] interrupt enables
   * - 0x050, 0x054
     - ``TLM_MISSING_LO``, ``_HI``
     - W1C
     - --
     - 0
     - Missing-beat bit per core
   * - 0x058, 0x05C
     - ``TLM_OOS_LO``, ``_HI``
     - W1C
     - --
     - 0
     - Out-of-slot bit per core
   * - 0x060
     - ``RESULT_STATUS``
     - RO
     - --
     - 0
     - [0] estimator, [1] averager, [2] capping controller, [3] allocator.
       Each bit is set at the end of its unit's first valid cycle after
       reset and reads 1 from the next cycle (epoch cycles 293, 294, 326 and
       646 of epoch 1)

.. list-table:: Epoch results (live outputs of the units, held by them between updates)
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x080
     - ``EST_TOTAL_MW``
     - RO
     - 0
     - [19:0] epoch power
   * - 0x084
     - ``EST_DYN_MW``
     - RO
     - 0
     - [19:0] dynamic part
   * - 0x088
     - ``EST_LEAK_MW``
     - RO
     - 0
     - [19:0] leakage part
   * - 0x08C
     - ``AVG_FAST_MW``
     - RO
     - 0
     - [19:0] fast-window average
   * - 0x090
     - ``AVG_SHORT_MW``
     - RO
     - 0
     - [19:0] short-window average
   * - 0x094
     - ``AVG_LONG_MW``
     - RO
     - 0
     - [19:0] long-window average
   * - 0x098
     - ``CAP_GRANT_MW``
     - RO
     - 0
     - [19:0] granted budget
   * - 0x09C, 0x0A0
     - ``CAP_INTEG_LO``, ``_HI``
     - RO
     - 0
     - Integrator, sign-extended to 64 bits
   * - 0x0A4
     - ``CAP_HEADROOM``
     - RO
     - 0
     - Minimum scaled headroom, 24-bit signed, sign-extended to 32 bits
   * - 0x0A8
     - ``CAP_STATUS``
     - RO
     - 0x1F
     - [4:0] binding limit index, [8] high saturation, [9] low saturation
   * - 0x0AC
     - ``ALLOC_FLOOR_SUM_MW``
     - RO
     - 0
     - [19:0] sum of the floors of present domains
   * - 0x0B0
     - ``ALLOC_STATUS``
     - RO
     - 0
     - [0] floor limit

.. list-table:: Limits, windows and capping
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0x100
     - ``LIM_FAST_MW``
     - RW
     - Epoch
     - 200000 (0x30D40)
     - [19:0] fast limit (``limit_mw[0]``)
   * - 0x104
     - ``LIM_SHORT_MW``
     - RW
     - Short
     - 180000 (0x2BF20)
     - [19:0] short limit (``limit_mw[1]``)
   * - 0x108
     - ``LIM_LONG_MW``
     - RW
     - Long
     - 160000 (0x27100)
     - [19:0] long limit (``limit_mw[2]``)
   * - 0x10C
     - ``LIM_ENABLE``
     - RW
     - Epoch
     - 0x7
     - [22:0] enable per limit slot (0 to 2 power, 3 to 6 rail current,
       7 to 22 thermal)
   * - 0x110
     - ``WIN_SHORT_LEN``
     - RW
     - Short
     - 4
     - [7:0] short window in epochs, zero refused
   * - 0x114
     - ``WIN_LONG_LEN``
     - RW
     - Long
     - 16
     - [7:0] long window in epochs, zero refused
   * - 0x118
     - ``AVG_SHORT_SHIFT``
     - RW
     - Short
     - 1
     - [3:0] short EWMA shift
   * - 0x11C
     - ``AVG_LONG_SHIFT``
     - RW
     - Long
     - 3
     - [3:0] long EWMA shift
   * - 0x120
     - ``CAP_KP``
     - RW
     - Epoch
     - 0x1400
     - [15:0] proportional gain, Q4.12
   * - 0x124
     - ``CAP_KI``
     - RW
     - Epoch
     - 0x0600
     - [15:0] integral gain, Q4.12
   * - 0x128
     - ``CAP_MIN_MW``
     - RW
     - Epoch
     - 0
     - [19:0] lower grant clamp
   * - 0x12C
     - ``CAP_MAX_MW``
     - RW
     - Epoch
     - 0xFFFFF
     - [19:0] upper grant clamp
   * - 0x130
     - ``EST_DYN_SCALE``
     - RW
     - Epoch
     - 0
     - [15:0] dynamic scale
   * - 0x134
     - ``EST_LEAK_SCALE``
     - RW
     - Epoch
     - 0
     - [15:0] leakage scale
   * - 0x138
     - ``ALLOC_MANUAL``
     - RW
     - Epoch
     - 0
     - [0] manual P-state targets
   * - 0x180 + 4i
     - ``CAP_GAIN(i)``, i = 0 to 22
     - RW
     - Epoch
     - 0x0100
     - [15:0] headroom gain of limit slot i, Q8.8

.. list-table:: Estimator and allocator tables
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0x200 + 4i
     - ``EST_WEIGHT(i)``, i = 8q + e, 0 to 127
     - RW
     - Epoch
     - 0
     - [11:0] weight of event e at voltage index q
   * - 0x400 + 4i
     - ``EST_LEAK(i)``, i = 8r + c, 0 to 127
     - RW
     - Epoch
     - 0
     - [15:0] leakage entry of row r (voltage) and column c (thermal)
   * - 0x600 + 4k
     - ``ALLOC_WEIGHT(k)``, k < NA
     - RW
     - Epoch
     - 128
     - [7:0] weight of allocation domain k
   * - 0x700 + 4k
     - ``ALLOC_FLOOR_MW(k)``, k < NA
     - RW
     - Epoch
     - 0
     - [15:0] floor of domain k
   * - 0x800 + 4k
     - ``ALLOC_CEIL_MW(k)``, k < NA
     - RW
     - Epoch
     - 0xFFFF
     - [15:0] ceiling of domain k
   * - 0x900 + 4k
     - ``ALLOC_MANUAL_TARGET(k)``, k < NA
     - RW
     - Epoch
     - 0
     - [3:0] manual P-state target of domain k
   * - 0xA00 + 4k
     - ``ALLOC_TARGET(k)``, k < NA
     - RO
     - --
     - 0
     - [3:0] allocator target of domain k
   * - 0xB00 + 4q
     - ``ALLOC_PCOEF(q)``, q = 0 to 15
     - RW
     - Epoch
     - 0
     - [15:0] dynamic power coefficient of P-state q
   * - 0xB40 + 4q
     - ``ALLOC_VSQ(q)``, q = 0 to 15
     - RW
     - Epoch
     - 0
     - [15:0] squared voltage of P-state q

.. list-table:: DVFS
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0xB80 + 4q
     - ``DVFS_VF(q)``, q = 0 to 15
     - RW
     - Direct
     - vcode 0x50 + 8q, fcode 0x40 + 12q
     - [15:8] voltage code, [7:0] frequency code. Refused while enabled,
       busy or with a domain error flag set
   * - 0xBC0
     - ``DVFS_CTRL``
     - RW
     - Direct
     - 0
     - [0] enable
   * - 0xBC4
     - ``DVFS_BOOT_PSTATE``
     - RW
     - Direct
     - 0
     - [3:0] boot P-state
   * - 0xBC8
     - ``DVFS_VREG_TIMEOUT``
     - RW
     - Direct
     - 2000
     - [15:0] regulator phase timeout in cycles
   * - 0xBCC
     - ``DVFS_PLL_TIMEOUT``
     - RW
     - Direct
     - 2000
     - [15:0] PLL phase timeout in cycles
   * - 0xBD0
     - ``DVFS_REQ_GAP``
     - RW
     - Direct
     - 300
     - [15:0] cycles a request stays low after a withdrawal or reset
   * - 0xBD4
     - ``DVFS_STATUS``
     - RO
     - --
     - 1
     - [0] busy
   * - 0xBD8, 0xBDC
     - ``DVFS_VREG_ERR_LO``, ``_HI``
     - W1C
     - --
     - 0
     - Regulator domain error flags
   * - 0xBE0, 0xBE4
     - ``DVFS_PLL_ERR_LO``, ``_HI``
     - W1C
     - --
     - 0
     - PLL domain error flags
   * - 0xC00 + 4d
     - ``DVFS_VIDX(d)``, d < NV
     - RO
     - --
     - 0
     - [3:0] acknowledged voltage index of voltage domain d
   * - 0xD00 + 4f
     - ``DVFS_FIDX(f)``, f < NF
     - RO
     - --
     - 0
     - [3:0] locked P-state of frequency domain f

With every acknowledge low after reset, the DVFS sequencer is busy in cycles
0 to ``G`` (see Enable, busy and errors). ``DVFS_STATUS`` reads 1 for a read
whose setup phase is in those cycles, and a ``DVFS_VF`` or ``GB_STEP``
write whose access phase is in them is refused.

The VF table resets to a table whose voltage and frequency codes both rise
strictly with the P-state, from 0x50 and 0x40 at P-state 0 to 0xC8 and 0xF4
at P-state 15.

.. list-table:: Droop
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0xE00 + 4k
     - ``DRP_THRESH(k)``, k = 0 to 15
     - RW
     - Direct
     - 0x2420
     - [5:0] trip code, [13:8] re-arm code of cluster k
   * - 0xE40
     - ``DRP_FILTER``
     - RW
     - Direct
     - 0
     - [0] two-of-three filter on
   * - 0xE44
     - ``DRP_SCOPE``
     - RW
     - Direct
     - 0
     - [0] a trip throttles only its own group
   * - 0xE48
     - ``DRP_RELEASE_DWELL``
     - RW
     - Direct
     - 16
     - [15:0] cycles held on each release step
   * - 0xE50 + 4i
     - ``DRP_SEV_DEPTH(i)``, i = 0 to 5
     - RW
     - Direct
     - 4 (i + 1)
     - [5:0] depth below the trip code for severity level i + 2
   * - 0xE80
     - ``DRP_TRIPPED``
     - RO
     - --
     - 0
     - [15:0] cluster tripped
   * - 0xE84
     - ``DRP_GROUP_LEVEL``
     - RO
     - --
     - 0
     - Throttle level of group g in bits [4g+2:4g]
   * - 0xEC0
     - ``DRP_EVENT_LOG``
     - RO
     - --
     - 0
     - Read pops. [31] valid, [19:16] cluster, [5:0] detector code
   * - 0xEC4, 0xEC8
     - ``DRP_EVENT_TS_LO``, ``_HI``
     - RO
     - --
     - 0
     - Timestamp of the popped entry in the holding register
   * - 0xECC
     - ``DRP_EVENT_DROPPED``
     - WC
     - --
     - 0
     - [15:0] saturating count of dropped crossings, a write clears it
   * - 0xED0
     - ``DRP_EVENT_COUNT``
     - RO
     - --
     - 0
     - [5:0] entries held

With the reset thresholds every cluster trips at code 0x20 and re-arms at
0x24. A write of ``0x2A`` to ``DRP_THRESH(5)`` sets trip 0x2A and re-arm 0,
so cluster 5 re-arms at 0x2B, the trip code plus one.

.. list-table:: Current and thermal limiter
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0xF00 + 4r
     - ``CT_CUR_LIMIT(r)``, r = 0 to 3
     - RW
     - Direct
     - 0xFFF
     - [11:0] current limit of rail r
   * - 0xF10
     - ``CT_TRIP_COUNT``
     - RW
     - Direct
     - 3
     - [3:0] consecutive over-limit samples to trip
   * - 0xF14
     - ``CT_RELEASE_COUNT``
     - RW
     - Direct
     - 2
     - [3:0] consecutive under-limit samples to release
   * - 0xF18
     - ``CT_CUR_LEVEL``
     - RW
     - Direct
     - 4
     - [2:0] throttle level of a current trip
   * - 0xF40 + 4k
     - ``CT_THERM_LIMIT(k)``, k = 0 to 15
     - RW
     - Direct
     - 0x3FF
     - [9:0] thermal limit of cluster k
   * - 0xF80 + 4r
     - ``CT_CUR_LATEST(r)``, r = 0 to 3
     - RO
     - --
     - 0
     - [11:0] latest current sample of rail r
   * - 0xF90
     - ``CT_THERM_OVER``
     - RO
     - --
     - 0
     - [15:0] thermal code above its limit, per cluster
   * - 0xF94
     - ``CT_CUR_HOLD``
     - RO
     - --
     - 0
     - [3:0] rail-current hold, per rail
   * - 0xFC0 + 4k
     - ``CT_THERM_LATEST(k)``, k = 0 to 15
     - RO
     - --
     - 0
     - [9:0] latest thermal code of cluster k

.. list-table:: Early droop warning (page 0x1000)
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0x1000
     - ``WARN_CTRL``
     - RW
     - Direct
     - 0
     - [0] ``ENABLE``, warnings on
   * - 0x1004
     - ``WARN_SCOPE``
     - RW
     - Direct
     - 0
     - [0] ``GROUP``, a warning throttles only its own group
   * - 0x1008
     - ``WARN_LEVEL``
     - RW
     - Direct
     - 2
     - [2:0] floor level of a warning, 0 throttles nothing
   * - 0x100C
     - ``WARN_SHIFT``
     - RW
     - Direct
     - 0x52
     - [1:0] ``FAST`` shift, [6:4] ``SLOW`` shift
   * - 0x1010
     - ``WARN_HOLD``
     - RW
     - Direct
     - 64
     - [11:0] hold count loaded at a trip
   * - 0x1014
     - ``WARN_BLANK``
     - RW
     - Direct
     - 256
     - [11:0] blanking count loaded at a level decrease
   * - 0x1018
     - ``WARN_WINDOW``
     - RW
     - Direct
     - 128
     - [11:0] window of a trip for the statistics
   * - 0x1040 + 4k
     - ``WARN_THRESH(k)``, k = 0 to 15
     - RW
     - Direct
     - 0x0408
     - [5:0] ``RISE`` code, [13:8] ``REARM`` code of cluster k
   * - 0x1080
     - ``WARN_TRIPPED``
     - RO
     - --
     - 0
     - [15:0] warning flag of each cluster (W3, live)
   * - 0x10C0 + 4k
     - ``WARN_AVG(k)``, k = 0 to 15
     - RO
     - --
     - 0
     - [13:0] ``FAST`` average, [29:16] ``SLOW`` average of cluster k (W2,
       live, 8 fractional bits)
   * - 0x1100 + 4k
     - ``WARN_COUNT(k)``, k = 0 to 15
     - WC
     - --
     - 0
     - [15:0] saturating count of the trips of cluster k
   * - 0x1140 + 4k
     - ``WARN_HIT(k)``, k = 0 to 15
     - WC
     - --
     - 0
     - [15:0] saturating count of the crossings of cluster k that took the
       credit of a trip in the window (see Statistics)
   * - 0x1180 + 4k
     - ``DRP_UNWARNED(k)``, k = 0 to 15
     - WC
     - --
     - 0
     - [15:0] saturating count of the crossings of cluster k with no trip in
       the window before

``WARN_TRIPPED`` reads ``o_warn`` of W3 live: a read whose setup phase is
cycle ``t+3`` is the first to show the flag raised by sample ``t``.
``WARN_AVG(k)`` reads the averages of W2 live, for tuning the rise codes: a
read whose setup phase is cycle ``t+2`` returns the averages through sample
``t``. With the
reset settings the fast average has a shift of 2 and the slow one of 5, a
rise of 8 rate units trips a cluster, a rise below 4 re-arms it, and the
floor is level 2. Warnings are off until ``WARN_CTRL.ENABLE`` is written.

.. list-table:: Voltage guardband (page 0x1400)
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0x1400
     - ``GB_CTRL``
     - RW
     - Direct
     - 0
     - [0] ``ENABLE``, adaptation on
   * - 0x1404
     - ``GB_PERIOD``
     - RW
     - Direct
     - 16
     - [7:0] period in epochs, 0 for 256
   * - 0x1408
     - ``GB_HIGH``
     - RW
     - Direct
     - 4
     - [7:0] crossing count that raises the level by one
   * - 0x140C
     - ``GB_LOW``
     - RW
     - Direct
     - 0
     - [7:0] highest crossing count of a calm period
   * - 0x1410
     - ``GB_CALM``
     - RW
     - Direct
     - 4
     - [3:0] calm periods that lower the level by one
   * - 0x1414
     - ``GB_SEVERE``
     - RW
     - Direct
     - 0
     - [2:0] severity that sets the severe flag, 0 turns the rule off
   * - 0x1418
     - ``GB_MIN``
     - RW
     - Direct
     - 0
     - [1:0] lowest level
   * - 0x141C
     - ``GB_MAX``
     - RW
     - Direct
     - 0
     - [1:0] highest level, and every level while ``ENABLE`` is 0
   * - 0x1420
     - ``GB_STEP``
     - RW
     - Direct
     - 0
     - [4:0] voltage codes per level. Refused while enabled, busy or with a
       domain error flag set, as ``DVFS_VF``
   * - 0x1424
     - ``GB_PERIOD_LEFT``
     - RO
     - --
     - 0
     - [8:0] period down-counter
   * - 0x1428
     - ``GB_SEVERE_FLAGS``
     - RO
     - --
     - 0
     - [15:0] severe flag of each cluster
   * - 0x142C
     - ``GB_LEVELS``
     - RO
     - --
     - 0
     - Level of cluster k in bits [2k+1:2k]
   * - 0x1430 + 4w
     - ``GB_VLEVELS(w)``, w < 1 (rail) or 4 (ivr)
     - RO
     - --
     - 0
     - Acknowledged level of voltage domain 16w + j in bits [2j+1:2j]. The
       rail build has word 0 only, with its four rails in [7:0]
   * - 0x1440 + 4k
     - ``GB_COUNT(k)``, k = 0 to 15
     - RO
     - --
     - 0
     - [7:0] crossing count of cluster k in the current period
   * - 0x1480 + 4k
     - ``GB_CALM_COUNT(k)``, k = 0 to 15
     - RO
     - --
     - 0
     - [3:0] calm count of cluster k
   * - 0x14C0 + 4k
     - ``GB_RAISES(k)``, k = 0 to 15
     - WC
     - --
     - 0
     - [15:0] saturating count of the raise pulses of cluster k
   * - 0x1500 + 4k
     - ``GB_LOWERS(k)``, k = 0 to 15
     - WC
     - --
     - 0
     - [15:0] saturating count of the lower pulses of cluster k
   * - 0x1600 + 4i
     - ``GB_EST_SCALE(i)``, i = 16 (L - 1) + q, 0 to 47
     - RW
     - Epoch
     - 1024
     - [11:0] estimator weight scale of level L at voltage index q, 10
       fractional bits
   * - 0x1700 + 4i
     - ``ALLOC_VSQ_GB(i)``, i = 16 (L - 1) + q, 0 to 47
     - RW
     - Epoch
     - 0
     - [15:0] squared voltage of P-state q at level L

The status words read the guardband unit's outputs live, and ``GB_VLEVELS``
reads the DVFS sequencer's acknowledged levels live. When they first show a
decision, and how a counter clear meets a pulse, is given in
Voltage-guardband adaptation. Level 0 has no entries in the two tables,
because its estimator scale is exactly 1.0 and its squared voltages are
``ALLOC_VSQ``. After reset the scales are 1.0 and the squared voltages of
levels 1 to 3 are 0, so calibrate both tables for the codes actually
requested, saturation at 255 included, before you raise ``GB_MAX`` or
``GB_STEP``.

Results and status words read the units' outputs live, so their reset value
is the units' own reset value and they can change without a write. The
capping controller resets its binding index to 31, so ``CAP_STATUS`` reads
0x1F after reset. The header marks ``TIMEBASE_LO``, ``DVFS_STATUS`` and ``WARN_AVG`` as
volatile, which means they can change without a write, so their reset value
is the one seen in the cycle of the read. ``TIMEBASE_LO`` and
``DVFS_STATUS`` change from cycle 0, and ``WARN_AVG`` from cycle 2. The
timebase and the window registers are described in the timebase section.
