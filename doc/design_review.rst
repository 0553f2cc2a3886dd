Design review
=============

The plan was reviewed before any RTL was written, and
concrete cases were worked through it. A second review of the
plan added five cases, and rows 18 to 23 are faults found later in the
design itself. The early droop warning had its own review, in the last
table. After the changes of rows 21 and 22, the DVFS sequencer's
specification and RTL were read again, apart from their writing, working through the cycles in which an acknowledge, a timeout, a register
write, a grant or a reset meet. That read found no departure from the
specification. It found that a table rewrite which breaks the
specification's rewrite rule still leaves a regulator in boot mode (row 22). Each row below is a case that held for the plan,
its severity, the change that fixed it, and the test or run that covers it
now. Test names are those of ``make test`` (top-level tests without a
prefix, unit tests as ``<bench>:<test>``) and proofs are those of
``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The DVFS checks used believed values. A lowering whose acknowledges
       arrive just after each withdrawal leaves the rail near V(P3) while
       V(P10) is recorded, and a later raise runs F(P10) on it. A PLL raise
       outstanding while the rail is lowered, a reset with the rail left high
       and a VF-table rewrite during a handshake do the same.
     - Critical
     - Each voltage domain keeps a low bound and each frequency domain a high
       bound, tightened only by a completed handshake. Every PLL goes to the
       boot P-state after reset, or to P-state 0 when the boot P-state does
       not fit the lowest voltage of the table. A fresh handshake completes
       after an error clear before any raise. The VF table is writable only
       while DVFS is disabled and idle.
     - ``dvfs_reg_ack_after_withdraw``, ``dvfs_reg_held_through_reset``,
       ``dvfs_vf_write_busy``, ``dvfs:rail_faults``,
       ``dvfs:ivr_faults``, proof ``dvfs_freq`` for tables whose frequency
       codes do not fall, and proof ``dvfs_ceiling`` with
       ``dvfs_vf_falling``, ``dvfs_vf_falling_locked``,
       ``dvfs_vf_falling_ivr`` and ``ep_vf_falling`` for tables whose codes
       fall (row 21)
   * - 2
     - An acknowledge still high after reset, or a spurious one, completes
       the next request at once. An acknowledge that never falls hangs the
       domain with no error.
     - Critical
     - A request rises only after the acknowledge is seen low. Both phases
       are timed and feed the retry-then-error rule. After reset each port
       first waits for a low acknowledge.
     - ``dvfs_reg_held_through_reset``, ``dvfs_reg_stuck_high``,
       ``dvfs_pll_stuck_high``, ``dvfs_reg_timeout_twice``, proof
       ``dvfs_vreq``
   * - 3
     - Epoch n's power is acted on from epoch cycle 645 of epoch n+1, so
       after a 50 to 100 percent activity step at least 1.6 epochs run at the
       old operating point. A long-window shift of 4 or more settles in over 40
       epochs.
     - Critical
     - The allocator quantizes against full-activity prices and the grant is
       clamped to the fast limit (feed-forward bound). The long-window shift
       resets to 3.
     - ``ep_closed_loop``, ``pi_check.py``
   * - 4
     - Equal weights put every domain on the same P-state, so total power
       moves in 5 to 15 percent steps and the loop cycles around the 2 percent
       band.
     - Critical
     - Remainder promotion by one P-state from a pointer that rotates every
       epoch, by parallel prefix sum.
     - ``ep_alloc``, ``alloc:equal``, ``ep_closed_loop``
   * - 5
     - A package-wide droop trips 16 clusters in one cycle and ringing
       re-trips them a few cycles later. A log that takes one write a cycle
       loses most of them without counting.
     - High
     - A flop log that takes every trip of a cycle in cluster order, with the
       excess dropped and counted in the same cycle.
     - ``evt_log_burst_ringing``, ``evt_log_pop_push_full``,
       ``evt_log_overflow``, ``long_run``, ``regs:evtlog``
   * - 6
     - Severity was taken only at the crossing, which on a real slope is
       shallow, so the upper throttle levels were never used.
     - High
     - Severity is computed every cycle while a cluster is tripped. A rise
       escalates the level on the same 6-cycle path and restarts the dwell.
     - ``droop_directed``, ``droop_rand_*``, ``droop:latency``
   * - 7
     - The floor-limit flag held the integrator in both directions and
       arrived an epoch late, so after a load drop the loop stayed at the
       floors.
     - High
     - The floor sum is the lower clamp of the grant and the integrator, and
       integration away from a saturated side always proceeds.
     - ``ep_cap``, ``cap_ctrl:floor_then_drop``
   * - 8
     - Releasing a current-limit throttle dropped 16 cores from level 6 to 0
       in one cycle.
     - High
     - Current-limit trips feed the group's sequencer channel and release
       through its dwell ramp.
     - ``cur_limit``, ``droop:current``, proof ``droop_ramp``
   * - 9
     - A re-arm code at or below the trip code (as in the write of 0x2A to
       ``DRP_THRESH(5)``) makes the cluster trip every other cycle.
     - High
     - The effective re-arm code is the larger of the programmed one and the
       trip code plus one.
     - ``droop_directed``, ``droop:rearm``
   * - 10
     - A threshold write applied one cycle early to a code already in the
       pipeline, giving a 5-cycle latency or a missed crossing.
     - High
     - The settings in force at cycle t apply to the code sampled at t and
       travel with it.
     - ``droop_rand_*`` (threshold writes around crossings),
       ``droop:latency``
   * - 11
     - The estimator weighted a whole epoch with the boundary snapshot, so
       the epoch of a DVFS change was misread by 15 to 58 percent, and rail
       clusters held at a sibling's higher voltage were under-read.
     - High
     - The weight row follows the acknowledged voltage index and is blended
       across a change by its cycle.
     - ``ep_estimator``, ``ep_rail_mixed``, ``estimator:vchange``
   * - 12
     - With a small Ki the integrator wrapped after about 21,000 epochs and
       the grant jumped to the minimum.
     - Medium
     - The integrator is clamped to the grant range every epoch.
     - ``ep_cap``, ``cap_ctrl:windup_ki0``, ``cap_ctrl:windup_ki1``
   * - 13
     - A late acknowledge of an abandoned PLL or regulator request (after a
       reset or a timeout) completes the next request, so a PLL lock at P12
       is taken as the boot lock.
     - Critical
     - A device must drop its acknowledge within 256 cycles of its request
       falling. The request stays low for ``req_gap`` (reset 300, at least
       259) after every withdrawal and after reset before the acknowledge is
       checked low.
     - ``dvfs_late_ack_after_reset``, ``dvfs_reg_ack_after_withdraw``,
       ``dvfs:rail_faults``
   * - 14
     - The rail allocator priced each cluster at its own voltage, so one
       P12 cluster and three P4 clusters per rail draw about 239 W against a
       176 W table total, and an activity step overshoots the fast limit by
       about 36 percent.
     - Critical
     - In the rail build every cluster is priced at its rail's voltage, the
       highest that any present cluster of the rail needs, and the highest
       P-states are lowered in bounded rounds until the total fits.
     - ``ep_rail_mixed``, ``alloc:mixed_rail``
   * - 15
     - A committed window length of zero sets the next boundary to the
       boundary just passed, so the window never has another boundary and its
       limit is frozen until reset.
     - High
     - A zero window length is refused with ``PSLVERR`` and no state change.
     - ``reg_access``, ``commit_window``, ``regs:errors``
   * - 16
     - A raise acknowledged early in an epoch and a return later in the same
       epoch are reported as no change, so the estimator reads the epoch
       about 15 percent low.
     - High
     - After an acknowledged voltage change a regulator starts no request
       until the next epoch boundary, so each epoch has at most one change.
       Frequency reductions still proceed.
     - ``ep_vrep_return``, ``dvfs:rail_random``
   * - 17
     - A shadow write made after ``LIM_COMMIT`` and before the boundary could
       be loaded without being committed, or apply half of a new set.
     - Medium
     - While a commit group is pending, a write to any of its shadow
       registers is refused with ``PSLVERR``, so exactly the committed set is
       loaded at the boundary.
     - ``commit_window``, ``regs:commit``
   * - 18
     - A domain in error is not busy, so the VF table can be rewritten while
       that domain still holds bounds taken from the old table. After the
       error clear its frequency can exceed the new table's entry for the
       acknowledged voltage.
     - High
     - ``DVFS_VF`` writes are refused with ``PSLVERR`` while any regulator
       or PLL domain error flag is set.
     - ``vf_write_domain_error``, ``lock_vf_domain_error``,
       ``regs:errors``. The proofs ``dvfs_freq`` and ``dvfs_ceiling`` hold
       with and without the refusal, so they do not check this fix, and
       ``dvfs_ceiling`` also takes table writes during a domain error with
       tables whose frequency codes fall
   * - 19
     - In the rail build a promotion that raises a rail's voltage was checked
       only against the promoted cluster's ceiling, so a sibling on the same
       rail, priced at the higher voltage, could pass its own ceiling.
     - Medium
     - A trial that raises its rail is accepted only if every present
       cluster of that rail stays within its ceiling at the new voltage.
     - ``ep_rail_sibling_ceiling``, ``alloc:rail_ceiling``
   * - 20
     - With Kp 0x0800 and Ki 0x0400 a step of the long limit itself took 44
       to 45 epochs to settle, with 14 to 27 percent overshoot, although
       firmware changes limits far more often than workloads double.
     - Medium
     - The shipped gains are Kp 0x1400 and Ki 0x0600, checked by the SciPy
       model for both the activity step and long-limit steps down and up.
     - ``ep_limit_step``, ``ep_closed_loop``
   * - 21
     - Under a VF table whose frequency codes fall, a PLL could be raised
       within the ceiling of its regulator's old voltage while the regulator
       moved to a P-state of lower frequency. At the acknowledge the ceiling
       fell under that PLL, which then ran above the table's frequency for
       the acknowledged voltage.
     - Critical
     - Each regulator keeps a pending frequency code, the lowest frequency
       of the acknowledged voltage and of every voltage requested since, and
       its ceiling is the lower of that code and the frequency of its low
       bound. The ceiling therefore cannot fall at an acknowledge.
     - ``dvfs_vf_falling``, ``dvfs_vf_falling_locked``,
       ``dvfs_vf_falling_ivr``, ``ep_vf_falling`` and the ceiling assertions
       of ``lat_dvfs_vdom`` and ``lat_dvfs_fdom``. This is checked in
       simulation only, because the proof ``dvfs_freq`` assumes a table whose
       frequency codes do not fall. With the pending code in place
       ``dvfs_vf_falling`` no longer sees its PLL raised during the move, so
       it checks the ceiling in every cycle without reaching the raise that
       showed the fault
   * - 22
     - Under a VF table whose frequency falls from P0 to the boot P-state, a
       ``DVFS_BOOT_PSTATE`` write during the boot, after a PLL of the
       regulator had locked at P0, left the regulator in boot mode for good.
       Its boot request fitted only when every PLL on it ran at or below the
       boot P-state's frequency.
     - High
     - A regulator in boot mode requests P-state 0 when a PLL on it runs
       above the boot P-state's frequency, and reaches the boot P-state later
       by the normal rules. A table write that lowers the P0 frequency below
       a locked PLL, which the specification's rewrite rule forbids, still
       leaves the regulator in boot mode (``dvfs_boot_vf_rewrite``, a listed
       known issue).
     - ``dvfs_boot_falling`` (rail build only), assertions ``a_boot_starts``
       and ``a_boot_choice`` of ``lat_dvfs_vdom``
   * - 23
     - In the ivr netlist simulated from X, the level search's running sum
       and the ivr front's pricing accumulator carried their power-up X past
       the first-beat select. The first allocator run after reset published X
       in every ``ALLOC_TARGET``, ``ALLOC_FLOOR_SUM_MW`` and ``ALLOC_STATUS``,
       and the X reached the regulator and PLL ports.
     - Medium
     - Both registers have a synchronous reset.
     - The loop run of ``make gls`` in both builds. It follows four-state X,
       not the dependence of each result on a power-up value, so it does not
       show whether silicon could have published a wrong first result

Time-shared allocator
---------------------

The allocator was changed from one datapath per domain to lanes that stream
the domains one aligned row a beat. The change was reviewed
before its RTL was written, working from the requirements, the plan and the
allocator's specification. The rows below are
the cases found.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - The budget counted from a grant at epoch cycle 362 while the schedule
       then allowed the grant until 400. A grant at 395 plus a 330-cycle run
       ended at 725, past the 700 at which the targets were then due.
     - Serious
     - The grant comes in epoch cycle 325, and the allocator's fixed latency
       of 320 cycles puts its targets in epoch cycle 645.
     - Assertion ``a_valid_latency`` of ``lat_alloc_publish``, in every
       top-level test of both builds and in every ``alloc`` unit test, and
       the assertions ``a_grant_at_schedule`` and ``a_targets_at_schedule``
       of ``lat_pmc``, which check the grant in epoch cycle 325 and the
       targets in epoch cycle 645 in every top-level test of both builds.
       ``result_timing`` reads the results at those cycles. The unit's own
       ``a_start_in_schedule`` and ``a_valid_in_schedule`` bound them by
       the latest cycles 362 and 700, because the unit benches place the
       grant in other cycles
   * - A2
     - A walk of aligned rows from the row that holds p = 37 (16 lanes)
       visits domains 32 to 36 first. With 32 and 37 both candidates at
       40 mW and R = 40 it promotes 32 where the specification promotes 37.
     - Serious
     - The walk takes ``ceil(NA / LANES) + 1`` beats for every p, masks the
       lanes below ``p mod LANES`` in the first beat and from it up in the
       last, carries the running sum and writes the promoted flags with
       per-lane enables.
     - ``alloc:rotation`` (every pointer position, both builds),
       ``promote:pointers_n16``, ``promote:pointers_n64``,
       ``promote:pointers_n16_l2``, ``promote:pointers_n16_l8``
   * - A3
     - In the rail build a lane that prices one cluster alone charges
       cluster 1 for the rail rise that cluster 0 already paid (increments
       2,200 and 2,200 instead of 2,200 and 600), so with R = 2,800 it
       promotes one cluster where the specification promotes two.
     - Serious
     - The rail candidates and increments come from four per-rail walks of
       four dependent trials on the rail pricing, all rails together. Only
       the prefix and the quantization are laned.
     - ``alloc:rail_raise`` (every pointer position),
       ``alloc:rail_ceiling``, ``ep_rail_sibling_ceiling``
   * - A4
     - An allocation array written on every level pass holds the allocation
       of the last rejected trial (up to 1 mW above the final level's), so a
       domain at 1,199 mW with a 1,200 mW price quantizes one P-state high.
     - Minor
     - One more pass at the final level writes the allocations that feed
       the quantizers.
     - ``alloc:final_bit``
   * - A5
     - Targets written beat by beat change ``o_target`` several cycles
       before ``o_valid``.
     - Minor
     - The targets are loaded into the output register in the ``o_valid``
       cycle.
     - Assertion ``a_outputs_held`` of ``lat_alloc_publish`` and the output
       hold check of every ``alloc`` unit test
   * - A6
     - In the rail build the cell bound, not the level search, sets the lane
       count, and the lowering rounds and walks need cycles of their own.
     - Minor
     - The rail build's lane counts follow from its cell bound, and its
       cycle budget per phase includes the lowering and the walks.
     - The cell counts of the allocator partitions from
       ``make pnr PNR_STEP=synth``, and the phase assertions
       (``a_*_at_spec``) of ``lat_alloc_rail``

Early droop warning
-------------------

The early droop warning was planned as the first later feature. Concrete
cases were worked through its plan and its budgets were recomputed before
the specification was written, which found the six cases below. Each changed the plan, and the specification follows the
changed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The issue rate is the throttled rate. On a steady full-rate load a
       trip at level 2 lowers the rate, the cluster re-arms, the ramp's step
       to level 1 raises the rate and the rise trips again, every 140 cycles
       for ever. With scope all, every step of a droop ramp re-trips a
       warning and holds the droop level.
     - High
     - Trips of a group's clusters are blanked for ``WARN_BLANK`` cycles
       after every level decrease of that group. A warning is a floor at
       ``WARN_LEVEL`` and never holds a channel above it. The bench's cores
       lower their issue rate with their throttle level.
     - ``warn_steady_one_trip``, ``warn_droop_ramp_floor``, ``droop:warn``.
       ``make formal``, ``droop_ramp`` (the floor, and the release property
       that a warning never restarts the dwell above its floor)
   * - W2
     - ``WARN_RISE`` written to 0 on a cluster holding a warning leaves the
       re-arm range empty, and a steady rate then holds the group at the
       warning level for ever.
     - Medium
     - A rise code of 0 releases the cluster's flag in the next cycle. The
       effective re-arm code is ``max(1, min(WARN_REARM, WARN_RISE))``.
     - ``warn_rise_zero_release``. ``make formal``, ``warn_trip`` (the
       flag table with the effective re-arm code), and ``a_flag_table`` of
       ``lat_droop_warn`` in every simulation
   * - W3
     - The cluster sum, subtract, variable shift and add in one stage take
       an estimated 2.5 to 2.9 ns against a 2.5 ns period, and the average's recurrence
       cannot be pipelined.
     - Medium
     - The cluster sums are formed in their own stage (W1). The slow shift
       is at most 7 with 8 fractional bits (14-bit state), and the update is
       one carry-save add.
     - ``make synth`` of both builds, the unit's own synthesis in
       ``make pnr PART=droop_warn`` and its routed layout at both corners
   * - W4
     - After a reset in mid-traffic both averages start at 0, so an enable
       early in boot trips all 16 clusters at once.
     - Low
     - Both averages load the first cluster rate after reset.
     - ``warn_reset_enable``, ``droop_warn:reset_full``
   * - W5
     - Counting one hit per trip needs a record of every pending trip.
       Trips at samples 0 and 40 and a crossing at 60 give 2 by the plan's
       rule and 1 with one timer, so a model written from the plan disagrees
       with the RTL.
     - Low
     - A hit is a crossing within ``WARN_WINDOW`` cycles of the cluster's
       latest trip, at most one per trip, held by one window count and one
       credit flag per cluster.
     - ``warn_window_two_trips``, ``droop_warn:example``
   * - W6
     - A warning or droop that raises no level changes no port, so a
       latency count that includes it checks only that the level is at
       least the expected one, and a broken path passes.
     - Low
     - Only events that raise the level in force count toward the 10,000,
       and the run reports how many counted.
     - ``long_run``, whose post script counts only raising events and
       fails below 10,000 warnings. ``make formal``, ``warn_latency``

Voltage-guardband adaptation
----------------------------

The voltage-guardband adaptation was planned as the second later feature.
Its plan was reviewed in its first version, in which the guardband was any
offset of 0 to 15 codes per cluster, by working concrete cases through it
and recomputing its budgets. The five cases G1 to G5 changed the plan, and the
specification follows the changed plan. G6 is a fault that the layouts of
the design found.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The allocator was priced at the largest guardband while the grant is
       clamped at the fast limit. With long and fast limits both 250 W and
       every cluster at guardband 0, allocations summing to 250 W draw about
       213 W at full activity, and the long window settles 15 percent under
       the limit with the integrator at its clamp.
     - High
     - Four levels. ``ALLOC_VSQ`` has one row per level, and each domain is
       priced at the larger of its decided level and the level its voltage
       domain had acknowledged in the grant cycle, in both builds, within the
       allocator's latency and cell bounds.
     - ``gb_closed_loop``, ``gb_fixed``, ``alloc:levels``,
       ``alloc:levels_top``, ``alloc:levels_cheap``, cover point
       ``c_alloc_gb_acked_above``
   * - G2
     - One factor per guardband from one nominal voltage was off by 5 to 12
       percent, charged a saturated code the full factor, and charged a late
       raise to the whole epoch.
     - High
     - ``GB_EST_SCALE`` per level and row, applied to the weights of the
       acknowledged (index, level) pair before and after the epoch's one
       change and blended by its cycle.
     - ``gb_estimator``, ``estimator:gb_change``, ``estimator:gb_max``,
       ``estimator:gb_random``
   * - G3
     - A retry or a recovery keeps its move's code, so a latency target on
       the first request after epoch cycle 646 fails at the first timeout.
     - Medium
     - The target is stated on new moves. Retries and recoveries keep their
       code and are counted apart.
     - ``long_run`` (7,875 new moves checked for the level in force at
       their start, 57 retries and 28 recoveries counted apart),
       ``gb_dvfs_faults``, ``gb_level_in_flight``, ``dvfs:rail_levels``,
       ``dvfs:ivr_levels``, ``dvfs:rail_level_reset_error``
   * - G4
     - A detector model that follows the regulator voltage sees a P-state
       move as a droop: cluster 5 moved from P7 to P3 trips with no droop.
     - High
     - The detector model adds its gain times the acknowledged code minus
       the table code of the acknowledged index.
     - ``gb_detector_traffic``
   * - G5
     - Severity read only at the crossing is the shallowest point of a
       droop, so rare deep droops never set the severe flag and the level
       steps down under them.
     - Medium
     - The severe flag is set in any tripped cycle at or above
       ``GB_SEVERE``.
     - ``gb_severe_deepening``, ``guardband:severe``, proof ``gb_level``,
       cover point ``c_gb_severe_after_cross``
   * - G6
     - Pricing at guardband levels put new logic between partition budgets
       in both allocator fronts. In the rail build the level select of the
       squared-voltage table lay between the register block's wire (20% of
       the period) and the wire to the pricing stage (30%), and the front's
       global route missed setup by 78.8 ps. In the ivr build the publish
       stage's check flag, a partition input at 20%, selected the row and
       P-state of every pricing lane ahead of the candidate compare, and
       the front missed by 66.9 ps.
     - Medium
     - The rail voltage terms settle at 40%, and the rail front's setup is
       repaired to 40 ps beyond zero like the ivr front's. The ivr front
       times the check phase with its own counter from the hand-over, and
       the publish stage's flag only feeds an assertion.
     - ``make pnr PART=alloc`` (rail routed clean, ivr through its global
       route) and ``PART=alloc_rail_price``,
       assertion ``a_check_follows_publish``, the ``alloc`` unit tests,
       ``ep_alloc``, ``ep_alloc_reset``, mutant M112
