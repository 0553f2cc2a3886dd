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
Verification models follow them unless a test injects a fault.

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
  that like any other fall.
* At reset release a PLL may run at any frequency. A regulator holds at least
  the voltage ``vf[boot_pstate].vcode``, which for the reset boot P-state 0
  is the lowest voltage of the table.

``req_gap`` must be at least 259 cycles (the abort time plus the two
synchronizer cycles plus one), so a late acknowledge of an abandoned request
has always fallen before the next request rises. Its reset value is 300. Each
timeout must cover the device's worst move or lock time plus the three
cycles from the device raising its acknowledge to the sequencer seeing it.

Handshake engine
~~~~~~~~~~~~~~~~

Each port has one engine. It holds the code that it was started with and
drives the request. ``T`` is ``max(timeout, 1)`` and ``G`` is
``max(req_gap, 1)``, both read from ``i_cfg`` in the cycle that uses them.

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
seen low, and stays high for at most ``T`` cycles. After reset every engine
is in Gap, so each port first keeps its request low for ``G`` cycles and then
waits, under the timeout, for its acknowledge to be low.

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

Each regulator ``d`` keeps a voltage low bound ``vlb[d]``, a P-state index.
Each PLL ``f`` keeps a frequency high bound ``fhb[f]``, a frequency code.

.. list-table::
   :header-rows: 1

   * - Event
     - Voltage low bound
     - Frequency high bound
   * - Reset
     - 0
     - 0xFF
   * - Request started to index ``q``
     - ``min(vlb, q)``
     - ``max(fhb, vf[q].fcode)``
   * - Code acknowledged (index ``q``)
     - ``q``
     - ``vf[q].fcode`` of the request
   * - Timeout, error, clear
     - unchanged
     - unchanged

The code of a request is latched when it starts (``vf[q].vcode`` or
``vf[q].fcode`` read in that cycle). The ceiling of regulator ``d`` is
``vf[vlb[d]].fcode``. A bound that was widened by a request is tightened
only when a code is acknowledged, so a withdrawn or abandoned request keeps
counting until a later handshake completes. The acknowledged voltage index
``o_vidx[d]`` becomes ``q`` and the locked P-state ``o_fidx[f]`` becomes
``q`` in the cycle after the acknowledge. Both reset to 0. ``o_vidx``
resetting to 0 is only a report value, because the low bound is what the
checks use.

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
The voltage target of regulator ``d`` is the highest ``T[f]`` of its PLLs.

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
     - ``boot_pstate``
     - Every PLL of ``d`` has left boot mode
   * - Fresh
     - ``vlb[d]``
     - None more
   * - Normal
     - voltage target
     - ``q`` differs from ``o_vidx[d]``

and in every mode also when every PLL of ``d`` has ``fhb[f] <= vf[q].fcode``
(the request fits) and the regulator is not holding after a change. A
regulator acknowledge seen in cycle ``t`` takes effect in ``t+1`` (see the
voltage report), and it blocks every start of ``d`` up to and including
epoch cycle 1023 of the epoch that contains ``t+1``. A start is possible
again from epoch cycle 0 of the next epoch. An acknowledge seen in epoch
cycle 1023 therefore blocks the whole of the following epoch. Counted by the
cycle in which they take effect, each epoch has at most one change of
``o_vidx[d]``. The retry of a handshake in flight is not a start and is not
blocked.

.. list-table:: PLL ``f`` on regulator ``d`` starts a request to index ``q`` when
   :header-rows: 1

   * - Mode
     - ``q``
     - Condition
   * - Boot
     - ``boot_pstate``
     - None more (the ceiling does not apply)
   * - Fresh
     - ``min(T[f], o_fidx[f])``
     - ``vf[q].fcode`` is at most the ceiling of ``d``
   * - Normal
     - ``T[f]``
     - ``q`` differs from ``o_fidx[f]``, ``vf[q].fcode`` is at most the
       ceiling of ``d``, and if ``q > o_fidx[f]`` the regulator is in normal
       mode

and in every mode also when no P-state command of ``f`` is waiting and
regulator ``d`` does not start a request in the same cycle. When both want
to start in one cycle, the regulator starts and the PLL waits.

These rules give the ordering. A raise waits until the voltage low bound
allows the new frequency, so the voltage is requested and acknowledged first.
A lowering of frequency starts at once, and the voltage follows only when
every PLL on the regulator fits the lower voltage, one epoch boundary at a
time. After reset each PLL first goes to ``vf[boot_pstate].fcode`` and then
its regulator to ``vf[boot_pstate].vcode``. The boot PLL request is the only
one that the ceiling does not limit, and it relies on the regulator rule
for reset release. After a clear the fresh handshake never raises a value:
the regulator requests its low bound and the PLL the lower of its target and
its last locked P-state.

The checks assume a VF table whose codes do not decrease with the P-state.
With any other table the rules above still apply as written, so a PLL code
never exceeds the ceiling of its regulator, but the ceiling is then no
longer tied to the lowest voltage the regulator may hold.

Cycle timing
~~~~~~~~~~~~

A decision in cycle ``t`` uses the registers of cycle ``t`` and shows at the
ports in ``t+1``. The common paths are these.

.. list-table::
   :header-rows: 1

   * - Event in cycle ``t``
     - Result
   * - ``i_target_valid`` high
     - New target used from ``t+1``, so a request can rise in ``t+2``
   * - A request starts with the acknowledge low
     - Request high and code valid from ``t+1``
   * - Regulator acknowledge seen
     - ``o_vidx`` and the ceiling change in ``t+1``, request low in ``t+1``, a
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
``o_ps_req[f]`` is low. A second acknowledge (a retry) in the grant cycle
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
   * - ``n_old``
     - The first epoch cycle ``k`` from 1 to 1023 of the ended epoch in which
       ``o_vidx[d]`` differs from its value in cycle ``k-1``, or 1024 if
       there is none. It is the number of cycles at ``old_idx``
   * - ``vcode``
     - The last acknowledged voltage code of ``d`` in epoch cycle 1023 of
       the ended epoch, or ``vf[0].vcode`` of that cycle if none was
       acknowledged since reset

An acknowledge seen in cycle ``t`` takes effect in ``t+1``, three cycles
after the acknowledge was first high at the device port. A change that takes
effect in epoch cycle 0 belongs to the epoch that it starts. The report
loaded in the first cycle after reset is ``{0, 0, 1024, 0}`` (the ended
"epoch" is the reset), and it is also the reset value.

Enable, busy and errors
~~~~~~~~~~~~~~~~~~~~~~~

When ``i_cfg.enable`` is 0 no request starts. Handshakes in flight,
including their retries, complete, and waiting P-state commands are sent.
``o_busy`` is high while any engine is in Gap, Low, Rise or Fall, or any
``o_ps_req`` is high. It is therefore high for the first ``G + 1`` cycles
after reset when the acknowledges are low. The register block refuses VF
table writes while the sequencer is enabled or busy, so a table change never
meets a handshake in flight. Bounds are indices and codes and survive a
table change, so rewrite the table only while every domain holds values that
are safe under both tables.

A domain in error keeps its bounds, so a regulator in error still limits the
PLLs on it, and a PLL in error still blocks a lowering of its regulator.
A PLL that fails in boot mode leaves its high bound at 0xFF, so its
regulator stays in boot mode until that PLL has been cleared and has locked.

Assertions and proofs
~~~~~~~~~~~~~~~~~~~~~

The modules assert, in simulation: a request stays high until it is
acknowledged or times out, it is withdrawn by its timeout, the code is
stable while requested, a request rises only after a low acknowledge, every
timed phase and the gap end on time, a start happens only in Idle, every PLL
code outside the boot request is at most its ceiling, a locked frequency
fits a regulator in normal mode, the voltage low bound never exceeds the
acknowledged or requested index, ``o_vidx`` changes at most once an epoch,
and every P-state request holds its command until granted.

Two SymbiYosys proofs run on small configurations.

.. list-table::
   :header-rows: 1

   * - Proof
     - Configuration
     - Properties
     - Kind
   * - Frequency ceiling
     - One regulator with two PLLs, any constant table whose frequency codes
       do not decrease, boot P-state 0, timeouts 3 and 2, gap 2. Every other
       input and reset are free
     - Every PLL code requested, and the code of every lock, is at most
       ``vf[vlb].fcode``
     - Unbounded, k-induction depth 4, with inductive invariants of the
       domain modules (code at most the high bound, high bound at most the
       ceiling once locked, low bound at most the requested index)
   * - Request bound
     - One handshake engine, timeout and gap any constant from 0 to 5, every
       input and reset free
     - A request is acknowledged or withdrawn within ``T`` cycles, a started
       handshake is back in Idle or Error within ``6T + G`` cycles, no busy
       stretch lasts more than ``6T + 2G`` cycles, a request never rises
       after a high acknowledge
     - Unbounded, property-directed reachability

Each proof has a cover run that reaches a raise above the table's lowest
frequency, an acknowledged handshake, and an error at exactly the
``6T + G`` bound, so the assumptions leave the behaviour alive.
