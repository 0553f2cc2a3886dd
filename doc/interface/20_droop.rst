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

In this section cycle ``t`` is the cycle in which the timebase reads ``t``,
and the sample of cycle ``t`` is the code on ``i_drp_code`` in that cycle. A
sample is taken at the end of every cycle in which ``i_rst_n`` is high. The
first sample after reset is the code of cycle 0.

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

A current trip uses ``cur_level`` in force in its sample cycle, since the
trip is formed combinationally from the sample port. A current trip with
``cur_level`` 0 raises nothing. A crossing always raises the level to at
least 1, because a tripped cluster has a severity of at least 1.

Release ramp proof
~~~~~~~~~~~~~~~~~~

The formal proof of the sequencer runs on ``lat_droop_seq`` alone with every
input free, except that ``release_dwell`` is limited to 0 to 4 to keep the
state space small. The dwell may change in any cycle. The proof covers every
group and every cycle whose preceding clock edge was out of reset:

* ``o_level`` falls by at most one in a cycle.
* ``o_level`` falls only after it has held its value for at least ``D``
  cycles, with ``D`` in force in the cycle before the fall.
* ``o_level`` rises only in the cycle after a cycle with an in-scope
  crossing, a current trip of its rail, or an in-scope tripped cluster whose
  severity is above the level.

It is a full (unbounded) proof by property-directed reachability (``abc
pdr``). A bounded cover run of depth 40 under the same assumptions reaches a
step from level 1 to 0 at a dwell of 4, which shows that the assumptions do
not block the ramp. The same properties, and a bound on how far the level
rises, are written as concurrent assertions in the RTL and are checked in
every simulation.
