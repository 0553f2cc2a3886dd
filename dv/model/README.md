# Epoch-loop reference model

The model reproduces the epoch loop of Latina-PMC from the interface
specification: telemetry slots, power estimator, limit averager, window
boundaries and commits, capping controller, budget allocator of both builds
(with the rail build's rail-voltage pricing and lowering) and the DVFS rules
that the estimator and the safety bound depend on. Every integer step follows
the specification bit for bit, so the top-level tests compare the design's
results with it on every epoch.

| File | Contents |
|---|---|
| `lat_ref.py` | The model: telemetry slots, estimator, averager, windows, capping controller, allocator |
| `test_lat_ref.py` | Self-tests on hand-worked cases, including the worked examples of the specification, and a synthetic log of three reset segments that `ep_check.py` must pass and on which it must report one wrong grant after the second reset |
| `plant.py` | Floating-point plant of the bench's cores, regulators and PLLs, and the table calibration that matches it |
| `regs_header.py` | Register addresses and reset values, read from the software header through the runner's parser |
| `ep_program.py` | Pre script of the epoch-loop tests, writes the stimulus program |
| `ep_log.py` | Cuts the bench log at every reset release, reads it whole or one segment at a time into timelines and replays the register writes with their commits |
| `ep_check.py` | Post script of the epoch-loop tests, checks the log against the model, each reset segment on its own from the model's reset state |
| `pi_check.py` | SciPy check of the shipped PI gains against the plant |
| `droop_model.py` | Droop path model, kept with the bench, with the early warning and its register page |
| `warn_ref.py` | Early droop warning: cluster rates, averages, flags, blanking, statistics and counters, the sequencer's channel update with the warning floor, and the warning page with its refusals |
| `test_warn_ref.py` | Self-tests of `warn_ref.py` on hand-worked cases, and a hand-worked bench log that `droop_model.py` must pass and on which it must report each of six altered lines |
| `gb_ref.py` | Voltage guardband: the unit's counts, severe flags, boundary decision, period counter, limits and pulses, the raise and lower counters, and the guardband page with its refusals, table commits and `IRQ_STATUS.GB_MAX_RAISE` |
| `test_gb_ref.py` | Self-tests of `gb_ref.py` on hand-worked cases of the rules and one-cycle outcomes of the voltage-guardband adaptation, two page replays that must pass and must each report one altered read, a hand-worked bench log that `droop_model.py` must pass and on which it must report each of five altered lines, and a hand-worked log that the level replay of `gb_check.py` must pass and on which it must report a changed level, an unread boundary, a shallower droop and a level raised by a crossing before the first enabled boundary |
| `selftest.py` | The runner of the self-tests of `test_warn_ref.py` and `test_gb_ref.py`, and the replay of a hand-worked bench log through a post script |
| `dvfs_ref.py` | Sequencer rules of the DVFS tests: the handshake engine, the safe bounds and the domain modes, with every code resolved to its P-state |
| `post.py` | Arguments and closing verdict of the post scripts, and the stretches of a bench log with the direct registers and error clears that the DVFS checks replay |
| `dvfs_program.py`, `dvfs_check.py` | Pre and post scripts of `dvfs_traffic`, and the pre script of `dvfs_devices` |
| `dvfs_devices_check.py` | Post script of `dvfs_devices`, which cuts the log into stretches as `ep_check.py` does and runs the checks of `dvfs_traffic` on every stretch |
| `dvfs_yield_program.py`, `dvfs_yield_check.py` | Pre and post scripts of `dvfs_pll_yield`, which reuse those of `dvfs_traffic` |
| `dvfs_clear_check.py` | Post script of `dvfs_err_clear`, which replays every handshake of the log through the engines of `dvfs_ref.py` and checks the error flags and `IRQ_STATUS.DVFS_ERR` in the setup cycle of every read and `o_irq` in every cycle |
| `dvfs_phase_check.py` | Post script of `dvfs_phase_writes` and `dvfs_phase_writes_rise_below`, which replays every handshake of each stretch through the engines of `dvfs_ref.py` and checks the timing writes that the test places inside each phase |
| `ep_reset_program.py`, `ep_reset_check.py` | Pre and post scripts of `ep_alloc_reset`, which plan the resets from the model's schedule and check each segment and the grant and publish cycles |
| `spec_cap_reset_program.py`, `spec_cap_reset_check.py` | Pre and post scripts of `spec_cap_reset_run`, which reset the block during a capping run and in its result cycle and check every segment and the reads placed around the first grant after each reset |
| `table_check.py` | Post script of `table_random`, which replays the register writes, commits, locks and resets of the log through its own map of the estimator and allocator tables, written from the register tables of the specification and compared with the software header, and checks every read and `PSLVERR` |
| `build_id.py` | Pre script of `build_id`, packs the `BUILD_ID` fields from the model's domain counts |
| `dvfs_gb_ref.py` | Guardband rules of the sequencer: the code of an (index, level) pair, the level targets loaded in epoch cycle 646, the level of every move and the acknowledged pairs replayed from the regulator ports |
| `gb_program.py`, `gb_check.py` | Pre and post scripts of the `gb_` epoch-loop tests, the post script with a replay of the guardband unit from the detector codes (see the verification guide) |

The estimator scales each weight row at the (index, level) pair of the
report, as `w * GB_EST_SCALE[L][q] >> 10` with level 0 at exactly 1.0,
before the blend. The allocator takes a price level per voltage domain and
prices every domain on it, and in the rail build every rail, from the
`ALLOC_VSQ_GB` row of that level (`ALLOC_VSQ` at level 0). With every level
at 0 both are the model of release 1.1.

Run the self-tests with `python3 dv/model/test_lat_ref.py`,
`python3 dv/model/test_warn_ref.py` and `python3 dv/model/test_gb_ref.py`. The pre script of every epoch-loop test
runs those of `test_lat_ref.py` first and refuses to write a program if one
fails. `droop_model.py` runs those of `test_warn_ref.py` first, all but the
bench log that runs `droop_model.py` itself, and those of `test_gb_ref.py`
in the same way, and fails when one fails.

## Epoch-loop tests

The tests are listed in `dv/tests/top/epoch.tests` and run in both builds
unless the line says otherwise.

| Test | What it checks beyond the common chain |
|---|---|
| `ep_estimator` | Voltage changes inside counted epochs, and in the rail build clusters held at a sibling's higher rail voltage |
| `ep_random_a` | 20 epochs with random epoch-group settings (fast limit, enables, gains, Kp, Ki, clamps, allocator and estimator tables, manual mode), current and thermal limits, gating, activity and skipped beats written every epoch |
| `ep_random_b` | The same with regulator and PLL acknowledges made late at random around the timeout, and domain errors cleared later |
| `ep_tlm_gating` | Cores gated mid-epoch and inside their own slot, missing and out-of-slot beats, the per-core status words, `IRQ_STATUS` and the first rise of `o_irq` |
| `ep_avg_window` | Short and long shifts and lengths committed at their boundaries, a refused shadow write while pending, boundary registers |
| `ep_cap` | Integrator held at its top clamp with Ki 0, 1 and 0xFFFF, grant at the floor sum with the limit exceeded, recovery after a load drop |
| `ep_alloc` | Equal weights with rotating promotion, floors above the budget, gated domains, manual mode, random weights and ceilings |
| `ep_alloc_reset` | 78 segments, each with its own weights, ceilings, floors, gating and fast limit, checked for two epochs and then reset in epoch 3 (the first segment for three epochs and reset in epoch 4), at 77 epoch cycles from 20 to the grant plus 400: every cycle from one before the grant to three after it, from 229 to 268 after it (the walks, promotion and pricing of both builds) and from 316 to 323 after it (around the publish). Each segment after a reset is checked against the model, `ALLOC_TARGET` reads 0 in cycle 0 and before the first result. The program plans the resets from the model's schedule (grant at epoch cycle 325, publish at 645). In the first segment the bench sees the publish at the floor-limit interrupt and then, with that bit cleared and only the capping saturation bits enabled, the grant of epoch 3, which saturates because the floor sum lies above the top of the grant range. It moves the 59 resets placed from the grant and the 11 placed from the publish (from 300 after the grant on) by what it saw, while the seven before the grant keep their epoch cycles, so a change of the grant cycle or of the allocator's run length shifts the sweep. The grant must come by epoch cycle 362, the publish by 700 and exactly 320 cycles after the grant |
| `ep_rail_mixed` | Rail build only: one cluster per rail at P12 and three at P4 with the table total at the fast limit, then a step from 50 to 100 percent activity. The fast window must stay within the fast limit plus 5 percent |
| `ep_vrep_return` | A raise acknowledged early in an epoch with a return targeted in the same epoch: at most one voltage change per regulator and epoch at the ports, and an estimate that differs from a no-change report |
| `ep_closed_loop` | Step from 50 to 100 percent activity with the loop closed. Prints the long-window settling and the fast-window overshoot beside the targets, then runs `pi_check.py` |
| `ep_limit_step` | The same activity step, then `LIM_LONG_MW` stepped from 160,000 to 120,000 mW at the long boundary of epoch 80 and back at epoch 128. The activity step is judged against the targets. The settling and overshoot of the limit steps are printed beside it as measured figures, and the test fails only when a step is not in force on its planned boundary or has not settled by the end of the run |
| `ep_floor_clamp_recovery` | Every domain at its floor with the short limit exceeded, then a load drop. The grant must leave the floor clamp on the first epoch with a positive headroom |
| `ep_rail_sibling_ceiling` | Rail build only. A pinned grant at which promotion raises a rail past a sibling's ceiling. No design target may lift a sibling over its ceiling |
| `ep_irq_flags` | The program of `ep_random_b` over 32 epochs, with `CAP_MIN_MW` drawn from 0, 0xFFFFF and a random value every epoch so that both saturation flags occur. Every epoch clears the three run bits of `IRQ_STATUS` at epoch cycle 150, enables only the capping bits in even epochs and only `FLOOR_LIMIT` in odd ones, and reads `IRQ_STATUS` at 960. Each read must hold the model's `sat_hi`, `sat_lo` and floor-limit flags of that epoch's runs. `o_irq` must be low from the cycle after each clear and rise exactly once when the enabled flag is high in the model, never otherwise, at one fixed epoch cycle for each source. The capping bits must be set from epoch cycle 325 to 333 and the floor limit from 320 cycles after the capping bits to 682, the cycles the schedule of the specification allows, so `o_irq` rises one cycle later. `IRQ_STATUS` is also read with its setup phase in epoch cycles 326 and 646, the first cycles in which the interrupt table lets it return the capping bits and `FLOOR_LIMIT` set, in two epochs of every four, and in 325 and 645 in the other two. A read in 325 or 645 must return the bit it comes before clear, and a read in 326 or 646 must return the model's flag of that epoch's run. The test fails unless each of the three flags is high in at least one epoch read in each of the two cycles. The random settings of each epoch are written from epoch cycle 330, and no error clear starts from 300 to 329 or from 620 to 649, so the bus is free for these reads The test class also compares every regulator, PLL, core and `o_irq` output just after each rising edge with its value just before the next one |
| `ep_gate_in_run` | 24 epochs in which a whole domain and a single core are gated or ungated at three cycles: one seen by the design in the grant cycle or in the cycle after it (in turn) and two inside the allocator run. The targets are compared with the model run on the core counts of the grant cycle, and the test fails unless, for each of one cycle before the grant and 1, 40, 160 and 319 cycles after it, at least one epoch's targets would differ with the core counts of that cycle. The outputs are watched inside every cycle as in `ep_irq_flags` |
| `ep_vf_falling` | A VF table written before the sequencer is enabled, with the frequency code falling at P6 and P11 and the voltage code at P9, and manual targets drawn every epoch from P0 and P4 to P12. Every PLL request must stay under the frequency of its regulator's low bound, which here can lie below that of a lower index. The test fails unless some PLL requests start at such a low bound and some PLL targets lie between that ceiling and the highest frequency at or below the low bound, where a monotonic reading of the table would let them start. The bench's safety monitor is off, because it reads the table as monotonic, and the outputs are watched inside every cycle as in `ep_irq_flags` |
| `dvfs_traffic` | 60 epochs of budget, limit, activity and gating changes with device faults and VF-table writes. Every handshake is replayed through the specification's engine, every start is checked against the start rules and the model's targets, and every landing against its lock. The test fails below 600 (rail) or 2,000 (ivr) landings |
| `dvfs_pll_yield` | A VF table in which P-states 2k and 2k+1 share the frequency code of 2k, and manual targets that jump to an even P-state and then move up and back down inside the pair. The first jump, from the boot P-state, is held for one more epoch, because its regulator raises are acknowledged after the next boundary and would block the regulators of the first pair epoch. Each pair move makes a regulator start and a PLL start due in the same cycle, so the PLL must start one cycle after its regulator. The checks of `dvfs_traffic` run unchanged, and they resolve every shared code as described under DVFS checks. A PLL raise inside a pair may start before the new voltage is acknowledged, because the acknowledged voltage already carries its frequency. One regulator and one PLL are made to time out twice, then repaired and cleared, so their fresh starts meet the shared codes as well. The test fails when an epoch with pair moves has no such yield, or when the faults leave no error and no fresh start |
| `dvfs_devices` | Five stretches, each from its own reset, with boot P-states 0, 8 to 15, 1 to 7, the low P-state of the edge stretch, and 1 to 15. Each stretch draws its regulator timeout (483 to 1,200 cycles), PLL timeout (40 to 600) and request gap (259 to 700, first written once every engine has left the reset gap). Latencies are 0 in the first stretch, at the device-rule limits in the second, and random in the third and fifth. In the third and fifth stretches both timeouts are raised and lowered back at epoch cycles 40 and 80, and the PLL timeout again at 650 and 670, in three epochs. The PLL timeout is then set to 1 for one write at epoch cycle 690 of the third epoch and the regulator timeout at epoch cycle 24 of the next, which times out every engine in Low, Rise or Fall, and the gap is raised, lowered back and set to 1 inside the Gap that follows. In the edge stretch every domain swings across 2 to 11 P-states at a slowed slew, so regulator acknowledges land in the last cycle before the timeout and one cycle after it in both directions (a timeout and a retry, no error), and PLL locks one cycle late put every PLL in error before a clear. The gap there is 259 with 256-cycle drops. Acknowledges held through two resets end in the reset gap, in the first Low phase, after one Low timeout and after two. Each reset comes with a request up. The test fails when a stretch misses the latency limits, an edge case, a boot start, a hold outcome, a fresh start after the clear, a clean first gap write or a handshake in flight at its reset, when no stretch has a timing write raised, lowered above the cycles spent or lowered to or below them that meets an engine in a phase it times, for each timeout and the gap, or when it checks fewer than 400 (rail) or 1,500 (ivr) landings |

Every test reads every result and status word at epoch cycle 1000 of epoch
0, before the first estimate, and compares each with the model's reset
state (for example `CAP_STATUS` reads 0x1F, the binding index 31 with both
saturation flags clear). Every test also checks, on every epoch with results, the estimator (total,
dynamic and leakage), the averager, the capping controller (grant,
integrator, headroom, binding limit and flags) and the allocator (every
target, floor sum and floor-limit flag) against the model, and every PLL
request, the boot request included, against the table frequency of its
regulator's voltage low bound. Each unit is fed the design's own results of the unit
before it, so a mismatch points at one unit.

A log with several resets is cut at every reset release, and each segment
is checked as a run of its own from the model's reset state. A segment that
the next reset cuts short ends in the cycle before that reset, and the lines
logged while the reset is asserted stay with it. Its failures name the
segment. The `dvfs_devices` checks cut their log in the same way, and their
failures name the stretch.

### Program

The pre script writes `program.txt` into the case folder. Each line is a
timebase cycle and a command, and the test runs the lines in order, each no
earlier than its cycle.

| Command | Action |
|---|---|
| `W <addr> <data>` | APB write, hexadecimal, must not answer `PSLVERR` |
| `WERR <addr> <data>` | APB write that must answer `PSLVERR` |
| `ACT <core> <permille>` | Core activity, core -1 for every core |
| `GATE <core> <0/1>` | Power-gate a core |
| `SKIP <core> <beat>` | Drop the next beat of a core |
| `OOS <core> <cycle>` | Send a beat outside the core's slot |
| `VFAULT`, `PFAULT <domain> <kind> <extra>` | Regulator or PLL fault |
| `RESULTS <epoch>` | Read every epoch result from epoch cycle 700 |
| `PROBE` | Read every result and status word before the first result |
| `STATUS`, `WINDOWS` | Read the telemetry status words, or the window registers |
| `PLANT <ack> <drop> <lock> <drop> <slew>` | Global regulator acknowledge and drop latencies, PLL lock and drop latencies, in cycles, and the regulator slew in cycles a code (`dvfs_devices`) |
| `RESET <limit> <offset> <cycles> <vcode>` | Wait up to `limit` cycles for a request, then `offset` more, and hold reset for `cycles`, with the bench regulators booting at `vcode` (`dvfs_devices`). Cycles of the lines that follow count from the release |
| `RESET <cycles> <FIXED, GRANT or PUBLISH>` | Reset at the line's cycle for `cycles` cycles, moved by the difference between the seen and the planned grant or publish cycle when placed from one of them (`ep_alloc_reset`, and `FIXED` in `spec_cap_reset_run`) |
| `WATCH <GRANT or PUBLISH> <cycle>` | Take the grant or publish cycle from the next rise of `o_irq`, planned at epoch cycle `cycle` (`ep_alloc_reset`) |
| `TARGETS` | Read every `ALLOC_TARGET` entry (`ep_alloc_reset`) |
| `LOG <name> <element>` | Read a register and log it as a `RES` line of the current epoch |
| `VGAIN <milli>` | Detector margin gain in thousandths (`gb_` tests) |
| `DROOP <mask> <depth> <hold>` | A droop of one code a cycle down to `depth` on the clusters of a hexadecimal mask, held for `hold` cycles and recovered over 8 |
| `READS <name>[:<element>] ...` | Read the registers back to back, the first setup phase in the line's cycle and each next one two cycles later, logged as `RAT <setup cycle> <name> <element> <value> <pslverr>` (`spec_cap_reset_run`) |

### Log lines

The test samples the design's inputs at each rising edge and logs them
against the timebase cycle in which the design sees them, together with its
outputs of that cycle: `S_PG`, `S_BEAT`, `S_THM`, `S_CUR`, `S_VACK`,
`S_VREQ`, `S_PACK`, `S_PREQ`, `S_PS`, `S_EP`, `S_IRQ`, and `S_PWR` (the
bench's core power averaged over an epoch). Register reads are `RES` lines.
The post script requires the epoch strobe at epoch cycle 3 of every epoch,
which ties the sampled cycles to the timebase.

Models of the droop path and the early warning read the bench's own input
lines instead. `DRP <tick> <k>:<code> ...`, `IR <tick> <64 hex digits>` and
`PG <tick> <mask>` give the detector codes, issue rates and power-gating
mask driven in that tick, which the design samples at the rising edge that
ends it. The sample's timebase cycle is the tick minus the tick of the last
`RST <tick> 1` line. An `IR` line lists core 0's rate first, and a `PG` mask
has core 0 in bit 0. Both are written in cycle 0 after every reset and then
at every change, so a value holds until the next line. Reset cycles have no
such lines, and the design takes no sample there.

### DVFS checks

The DVFS tests replay every handshake of the log through the engine of
`dvfs_ref.py` and rebuild the safe bounds and modes of every domain from
its starts, acknowledges and errors. The engine reads `DVFS_VREG_TIMEOUT`,
`DVFS_PLL_TIMEOUT` and `DVFS_REQ_GAP` by cycle from the writes of the log,
each value in force from the cycle after its access phase, and ends a Gap,
Low, Rise or Fall phase in the first cycle in which the count of cycles
spent reaches the value in force in that cycle. A value written inside a
phase is therefore compared with the cycles already spent. A port carries only a code, and the VF
table may give neighbouring P-states the same code. The code of a start is
resolved to the one P-state that the start rule of the domain's mode names:
the boot P-state, the fresh choice or the target, and in normal mode never
the index already held. An acknowledge takes the P-state of the request it
answers. A shared code that no rule decides is reported as a failure.

A PLL raise must find its new frequency at or below the frequency of its
regulator's acknowledged voltage. With codes that do not fall with the
P-state this follows from the ceiling rule, because the low bound never
lies above the acknowledged index. With strictly rising codes it means that
the voltage of the new P-state is acknowledged first. Inside a pair of
P-states that share a frequency, the PLL can raise before the new voltage
is acknowledged.

The allocator's valid strobe loads the sequencer's targets, so the targets
that the allocator publishes in epoch cycle 645 are in force from epoch cycle
646, as the DVFS sequencer's domain modes give it. Every start before epoch
cycle 646 must follow the targets of the previous epoch and every start from
646 on the new ones, and the prompt-start check takes the new targets from
646 as well. The checker counts the starts from epoch cycle 646 to 700 whose
new and old targets differ, because those are the starts that the exact cycle
decides.

## Plant and gains

`dv/tests/cases/closed_loop.json` holds the plant constants copied from the
bench's core, regulator and PLL models, the temperature at which the
allocator's P-state table is priced, the activity step and the long-limit
steps. `plant.py`
derives from them the estimator weights and leakage table and the
allocator's price table that both the closed-loop test and `pi_check.py`
use.

`pi_check.py` reads Kp, Ki, the limits and the shifts from the reset values
in the register header. It prints the closed-loop poles of the linearized
loop for each window and plant gain, then simulates the step with the
model's integer controller chain, the floating-point plant, the P-state
quantization and the DVFS timing, and prints the settling and the overshoot
beside the targets. It then runs the same activity step followed by the
long-limit steps of `closed_loop.json` and prints, for each step, the
epochs until the long window stays within 2% of the new limit, the epochs
until it stays within 2% of the step (the band of the linear figures), the
overshoot as a fraction of the step and the number of runs in which the
long limit binds. It exits 1 when a pole lies on or outside the unit
circle, 2 when a target is missed and 3 when a limit step does not settle
within 2% of the limit inside 40 epochs. Unless `--no-search` is given it
lists the gain pairs that meet the targets and settle both steps in both
builds, best first.

The shipped gains are Kp 0x1400 and Ki 0x0600. They were chosen from that
list. In `pi_check.py` they settle the activity step in 20 epochs in both
builds, and each limit step of 40,000 mW within 2% of the limit in 20
epochs. A unit step of
the limit in the linear loop settles in at most 36 epochs. With the fast
window binding and a plant gain of 1 the linear loop rings (pole radius
0.927, 31% overshoot of a step of the fast limit, with the allocator's
targets 320 cycles after the grant). The grant is clamped to
the fast limit, so that ringing cannot take the grant above it.

## Droop model and early warning

`droop_model.py` steps the front end, the current limiter, the sequencer,
the throttle tree and the warning unit of `warn_ref.py` through every cycle
from each reset release. It takes `DRP`, `CUR`, `IR`, `PG` and `WR` lines at
their tick. A value holds until the next line, and a log with no `IR` line
runs with every rate at 0, so no warning trips and the droop predictions
are those of a design without the warning. A served write of a warning
setting merges its strobed lanes and is in force from the next tick. A
served write of a counter clears it at the end of its access phase, before
that cycle's pulse is added. The model predicts the `PSLVERR` of every
transfer to the warning page and above it, and takes the answer of the log
for every other register, as before (`LOCK`, the droop settings and the
`IRQ_STATUS` clears).

A read is checked in its setup cycle, the tick before its `RD` line.

| Read | Expected |
|---|---|
| A settings word of the page | The value in force |
| `WARN_TRIPPED`, `WARN_AVG(k)` | The flags of W3 and the averages of W2 in the setup cycle |
| `WARN_COUNT(k)`, `WARN_HIT(k)`, `DRP_UNWARNED(k)` | The counter after the pulses of earlier cycles |
| `DRP_GROUP_LEVEL` | The sequencer's `o_level` in the setup cycle |
| `IRQ_STATUS` (`EVR` line) | Bits 10 and 11 compared, bit 11 set at the end of a cycle with a trip pulse |
| Unlisted word of the page, any address from 0x1800 (from 0x1400 with a header of release 1.1), a setup phase in reset | `PSLVERR` with zero data |

A write to `WARN_TRIPPED` or `WARN_AVG`, an unprivileged write of the page
and a settings write under `LOCK.DRP` must answer `PSLVERR`. `o_irq` is
compared in every logged cycle while no source but `EVT_OVERFLOW` and
`WARN_TRIP` is enabled.

The model also sorts the events that reach the sequencer. A warning trip
counts as a raise when its floor lifts a group in its scope above the level
in force, and a droop crossing when its trip row lifts a group in its
scope. Every other trip or crossing is counted as raising none. For every
raise, each port of each raised group must change to the new level exactly
7 cycles (warning) or 6 cycles (droop) after the sample, and not before.
The summary prints both counts and the number of raises timed.

| Summary line | Contents |
|---|---|
| `issue-rate lines, warning trips ...` | `IR` lines read, warning trips and crossings that raised the level in force or none, raises timed at the ports |
| `warning page ...` | Page and `DRP_GROUP_LEVEL` reads compared, transfers refused, writes served, counter clears |

The model skips a cycle only when every group level, flag, hold, blanking
and window count is 0, no pulse is in flight and both averages of every
cluster sit where the update leaves them unchanged at the present rate.

## Voltage guardband

`droop_model.py` also runs the guardband unit of `gb_ref.py` in every cycle
from each reset release. The unit counts the crossings and severe trips that
the front-end model shows in the same cycle, so a crossing of sample `t` is
counted in cycle `t + 2`, and it decides in every cycle whose timebase is a
multiple of 1,024. A served write of a setting is in force from the next
tick, and the unit copies the settings at every boundary, as the
specification states. The model follows `LOCK`, `DVFS_CTRL`,
`DVFS_REQ_GAP`, `LIM_COMMIT`, `IRQ_STATUS` and `IRQ_ENABLE` from the writes
that the log shows served.

A read of the page is checked in its setup cycle.

| Read | Expected |
|---|---|
| A setting, `GB_STEP` | The value written, merged by its strobes |
| `GB_PERIOD_LEFT`, `GB_SEVERE_FLAGS`, `GB_LEVELS`, `GB_COUNT(k)`, `GB_CALM_COUNT(k)` | The unit's registers in the setup cycle |
| `GB_RAISES(k)`, `GB_LOWERS(k)` | The counter after the pulses of earlier cycles, a clear in the access phase applied before that cycle's pulse |
| `GB_EST_SCALE(i)`, `ALLOC_VSQ_GB(i)` | The active copy, loaded from the shadow copy at the end of an epoch boundary with the epoch group pending |
| `GB_VLEVELS(w)` | 0 while no level has been above 0 or `DVFS_CTRL.ENABLE` has not been set since the reset, and otherwise not compared |
| `IRQ_STATUS` (`EVR` line) | Bit 12, set at the end of a cycle with the max pulse, a clear in the same cycle losing to it |
| Unmapped word of the page, a setup phase in reset | `PSLVERR` with zero data |

A write must answer `PSLVERR` when it is unprivileged, to a read-only word,
to a setting or `GB_STEP` under `LOCK.DVFS`, to `GB_EST_SCALE` under
`LOCK.EST` or to `ALLOC_VSQ_GB` under `LOCK.ALLOC`, to a table part while
the epoch group is pending, or to `GB_STEP` while `DVFS_CTRL.ENABLE` is set.
A `GB_STEP` write that none of these refuses is judged from the regulator
and PLL ports as `table_check.py` judges a `DVFS_VF` write: busy up to cycle
`DVFS_REQ_GAP` and while a request or acknowledge is high, idle once every
port has been low for NF + 8 cycles, and between the two the design's
answer is taken and counted apart. Domain errors are not followed. `o_irq`
is compared at every logged change while `GB_MAX_RAISE` is the only enabled
source.

A header without the page is read as a build of release 1.1, in which the
page's words are unmapped and the warning model checks them.

| Summary line | Contents |
|---|---|
| `guardband: ...` | Boundaries, enabled boundaries, period ends, level changes, pulses and severe flags set, page reads compared (those of `GB_LEVELS`, the number of boundaries whose levels were read back, and the number of boundaries that changed a level and were not read back before the next boundary or a reset), refusals, served writes, counter clears, `GB_STEP` writes judged and left to the sequencer, `GB_VLEVELS` reads not predicted, `GB_MAX_RAISE` sets, `IRQ_STATUS` reads compared and the cycles over which `o_irq` was compared |

A skip never passes a boundary, a pulse or a write that the unit has not
taken yet.
