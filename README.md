# Latina-PMC

Latina-PMC is a droop-response and power-capping controller for a 64-core
server processor. A droop detector that crosses its trip code throttles
every affected core port on the same cycle, exactly six cycles later. An
early warning watches the cores' issue rates and, when a cluster's rate
rises fast, raises the affected groups to a low throttle floor seven cycles
after the rise, so that the throttle can act before the supply droops. Once
every 1,024-cycle epoch the block estimates the chip's power from core event
counts, averages it over three windows, runs a PI loop against three power
limits, four rail-current limits and sixteen thermal limits, shares the
granted budget out among the cores and moves their voltage and frequency in
a safe order. A voltage guardband, adapted per cluster from its droop
statistics, is added to every regulator request. It runs on one 400 MHz
clock and is written in SystemVerilog.

```
  APB4 ---> lat_regs ------------------ settings to every unit --------------+
  o_irq <--   (shadows, commits, locks,                                      |
              interrupts)                                                    |
                  ^ pops          lat_timebase (64-bit timebase, epoch       |
                  |                             and window boundaries)       |
             lat_evt_log                                                     v
                  ^ crossings
  i_drp_code --> lat_droop_fe --> lat_droop_seq --> lat_thr_tree --> 64 core ports
                 (R1, R2)         (R3, 4 groups)    (S1, S2, S3)     throttle level,
  i_issue_rate -> lat_droop_warn ----^ (W1 to W3, a floor per group)
  crossings ----> lat_guardband (levels per cluster, to lat_dvfs and lat_alloc)
  i_cur_sample -> lat_cur_therm --trip-^               ^             P-state, epoch
  i_therm_code ->       |                              | P-state commands
                        v                              |
  i_tlm_data --> lat_tlm_tree --> lat_estimator --> lat_limit_avg --> lat_cap_ctrl
                                                                         |
                 regulators, PLLs <-- lat_dvfs_{rail,ivr} <-- lat_alloc_{rail,ivr}
```

## Release 1.1

This is release 1.1 of Latina-PMC, and `BUILD_ID` reads major version 1,
minor version 1 in both builds. Release 1.1 is release 1.0 with the early
droop warning and its register page added, and the APB address widened to
14 bits for that page. The release contains every feature listed below in
both builds. Under the specification's rules no known issue corrupts data
or stops the block. The one stall that is known, a regulator held in boot
mode after a VF table rewrite that the specification forbids, ends when the
table is written back (`dvfs_boot_vf_rewrite` and `dvfs_boot_vf_restore`).
Known issues lists every test that still fails and every weakness of the
checks.

Since release 1.1 the RTL has gained the voltage-guardband adaptation
(`lat_guardband`, its register page at 0x1400, the levels in the DVFS
sequencer, the estimator's guardband scale and the allocator's pricing at
each domain's level), in both builds. It is specified and tested at the top
level in both builds, its long run, cover points and synthesis are measured
(see Voltage-guardband adaptation under Measured results), and every
partition it touches is laid out again and routed clean except the ivr
allocator front, whose global route meets setup but whose detailed route
has not finished within the machine's memory. It is not yet part of a
release, and `BUILD_ID` still reads 1.1, because that partition is not yet
routed and no single `make pnr` over all partitions of a build has run
(`feature:guardband-closure` and `target:alloc-front-timing` in Known
issues). With its registers at their
reset values every level is 0 and the block behaves as release 1.1. The
table below is the sign-off of release 1.1. Its `make synth`, `make gls` and
layout rows are of the RTL before the guardband, apart from the layouts of the Layout
table that name it, and Measured results gives the `make synth` and `make
gls` figures of the present RTL. The figures of the test, coverage, proof
and mutant rows are those of release 1.1, and the `.ci/run` of the present
RTL, measured below the release figures, is the test of record for it.

The release was signed off with these commands on its RTL. The `make
synth`, `make pnr` and `make gls` figures are those of the RTL of this
release. The partitions whose RTL the warning did not touch keep their
layouts of release 1.0. Between the measurement of these figures and the
release, its RTL changed only in comments and in the simulation-only
assertions of the warning unit, which synthesis does not read.

| Command | Result |
|---|---|
| `.ci/run` | Passed on a fresh clone with an empty HOME, in 30 min 0 s on eight cores and 1 h 4 min 14 s on two (see the CI time table below) |
| `make lint VARIANT=rail`, `make lint VARIANT=ivr` | Clean in both builds |
| `make elab VARIANT=rail`, `make elab VARIANT=ivr` | No latch, combinational loop, undriven or multiply driven net in either build |
| `make test VARIANT=rail COVERAGE=1` | 222 of 224 tests passed, the other two listed known issues. Lines 2,098 of 2,098, branches 752 of 752, cover points 140 of 140 |
| `make test VARIANT=ivr COVERAGE=1` | 209 of 210 tests passed, the other one a listed known issue. Lines 2,047 of 2,047, branches 745 of 745, cover points 140 of 140 |
| `make formal VARIANT=all` | 34 of 34 proofs and covers passed |
| `make equiv` | The event log's entry write proved equivalent to the write before its rewrite |
| `make mutants VARIANT=all` | 62 rows: 55 killed, 5 proved equivalent by eqy, 2 waived with their reasons, none survived |
| `make synth VARIANT=rail`, `make synth VARIANT=ivr` | rail 273,836 cells, worst setup slack +364.8 ps. ivr 442,532 cells, +477.7 ps. Slow corner, before placement |
| `make pnr VARIANT=rail PART=name`, `make pnr VARIANT=ivr PART=name` | Every partition routed clean at the slow and fast corners at 400 MHz, 29 in the rail build and 16 in the ivr build, the ivr dvfs partition at 16 of its 64 regulator and PLL domains, each by its own run (see Layout) |
| `make gls VARIANT=rail`, `make gls VARIANT=ivr` | Both builds pass the netlist tests, the two warning tests among them, and the reset from X |

## Builds

| | rail | ivr |
|---|---|---|
| Voltage domains | 4 shared rails | 64 per-core regulators |
| Frequency and allocation domains | 16 clusters | 64 cores |
| File list | `rtl/lat_pmc_rail.f` | `rtl/lat_pmc_ivr.f` |

The estimator, limits, droop path and trees are the same in both builds.
Only the allocator and the DVFS sequencer differ. Both build lists name
`rtl/lat_pmc_common.f`, the files of the units both builds contain, with
`-f`.

## Features

- Droop front end with per-cluster trip and re-arm codes, hysteresis, an
  optional two-of-three filter and a programmable depth-to-severity table.
- Droop response sequencer with four group channels, escalation, a release
  ramp of one level per programmed dwell and immediate re-arm.
- Throttle distribution tree, a radix-4 three-stage destination-tag
  pipeline with core, cluster, group-mask and broadcast P-state commands and
  a round-robin arbiter.
- Telemetry collection tree with a fixed slot per beat, absent, missing and
  out-of-slot beats.
- Power estimator, bit-exact fixed point, with weights blended across a
  voltage change and bilinear leakage.
- Limit averager with a fast window and two EWMA windows whose boundaries
  are counted from the 64-bit timebase.
- Capping controller, a PI loop over the minimum of 23 limit headrooms with
  clamps, anti-windup and saturation flags.
- Budget allocator by weighted water-filling with floors and ceilings,
  quantization to 16 P-states, remainder promotion and, in the rail build,
  pricing at the rail voltage. The per-domain work streams through a few
  lanes one aligned row a beat, with a fixed latency of 320 cycles.
- DVFS sequencer with safe voltage and frequency bounds, timed four-phase
  handshakes, one retry, domain errors and at most one voltage change per
  epoch.
- Current and thermal limiter feeding the droop channels.
- APB4 register block with shadow registers committed at window boundaries,
  interrupts and a C register header (`sw/lat_pmc_regs.h`).
- Droop event log of 32 entries in flops that takes every crossing of a
  cycle in that cycle, in cluster order, with its timestamp and detector
  code, and counts the crossings it has no room for.
- Seven set-only lock bits, one per group of settings, that refuse writes
  with `PSLVERR` until reset.
- Early droop warning (`lat_droop_warn`): per-cluster issue rates with
  gated cores counted as 0, a fast and a slow average of each, a trip when
  the rise reaches a per-cluster code, a minimum hold and a re-arm code, and
  blanking after every level decrease of the cluster's group. A trip raises
  the groups in its scope to `WARN_LEVEL` as a floor that the droop and
  current trips rise above and ramp back down to. Per-cluster 16-bit counters
  of trips, trips followed by a crossing, and crossings with no warning, and
  an interrupt bit. The settings and counters are on their own register page
  at 0x1000, and the APB address is 14 bits, every address outside the map
  answering `PSLVERR`.
- Voltage-guardband adaptation (`lat_guardband`), not yet released: per
  cluster a crossing count, a severe flag set by any tripped cycle at or
  above `GB_SEVERE`, a calm count and a level of 0 to 3, decided at every
  epoch boundary (raise on a count at `GB_HIGH`, severe to `GB_MAX`, lower
  after `GB_CALM` calm periods, limits and an enable that sets every level
  to `GB_MAX`). The DVFS sequencer requests `min(255, vf[v].vcode + L *
  GB_STEP)` and moves on a level change alone, the estimator scales each
  weight by `GB_EST_SCALE` of the acknowledged index and level, and the
  allocator prices each domain at the larger of its decided and acknowledged
  level. The settings, levels, counts and counters are on the page at
  0x1400, with interrupt bit 12.

## Running

| Command | What it does |
|---|---|
| `make test VARIANT=rail` | Builds and runs every unit and top-level test of the rail build under Verilator |
| `make test VARIANT=ivr` | The same for the ivr build |
| `make test VARIANT=rail COVERAGE=1` | Runs the same test list with line, branch and cover-point coverage and fails when lines or branches fall below 90 percent or a cover point is never hit (`make coverage` is the same) |
| `make lint VARIANT=rail` | Verilator `-Wall` and slang `-Weverything` on the whole build |
| `make elab VARIANT=rail` | Yosys reads the whole build and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal VARIANT=ivr` | Runs the SymbiYosys proofs of the build, `JOBS` at a time. `VARIANT=all` runs those of both builds, and a proof that does not depend on the build only once |
| `make equiv` | Proves the droop event log equivalent to the log before its write rewrite, which it extracts from git (see Event log write equivalence). It runs the unbounded proof only, and the bounded check from reset runs when you name it |
| `make mutants VARIANT=rail UNITS="droop dvfs"` | Applies each mutant row of the build, or of the named units (`dv/mutants/mutants.tsv`), to a copy of the RTL and runs its test or its eqy proof. `SKIP="ID ..."` leaves rows out and lists them |
| `make synth VARIANT=rail` | Synthesizes the full build with the OpenROAD flow on ASAP7 (`syn/config.mk`, `syn/lat_pmc.sdc`) and prints cells, area, worst setup slack and the ten worst paths at the slow corner |
| `make pnr VARIANT=rail` | Lays out every partition of the build with the OpenROAD flow on ASAP7 and checks the figures of each (see Layout). `PART=name` runs one partition |
| `make gls VARIANT=rail` | Runs the gate-level checks on the netlist of `make synth`: top-level tests under Verilator and a reset from X in Icarus (Latina-PMC verification, Gate-level checks) |

`.ci/run` installs NumPy and SciPy in a virtual environment in `build/venv`
and runs lint, elab, formal and `make equiv`, `make
test COVERAGE=1` for both builds (the instrumented run is the test run) and
the mutant rows of both builds. `make synth`, `make pnr` and `make gls` run
outside CI. The test runs of both builds start first, side by side, because
the rail top bench and its `long_run` are the longest chain. The ivr tests,
the proofs and the mutants run at nice 5, so that this chain keeps its
cores. With four cores or more, the proofs of both builds (`make formal
VARIANT=all`), `make equiv` and the mutants of both builds (`make mutants
VARIANT=all`) start beside the tests, and lint and elab run while the top
benches build. On fewer cores the proofs and mutants start when the first of
the two test runs ends, because beside both test runs they starve the bench
builds past their 30-minute limit. The test runs, proofs, equivalence and
mutants write their logs to `build/ci_*.log`, which `.ci/run` prints when
each step ends, and lint and elab print straight to its output.
The flows expect Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys and eqy with yices and bitwuzla, OpenROAD-flow-scripts with the ASAP7 platform
and Python 3.11 or 3.13 with NumPy and SciPy.

The environment is made from the first `python3` on your `PATH`, because a
system Python such as that of Debian 13 refuses pip installs into its own
packages, and it is made again when another interpreter comes first. Every
step of `.ci/run` runs with `build/venv/bin` first on the `PATH`. To run the
tests by hand with that Python, you can put it first yourself:

```
PATH=$PWD/build/venv/bin:$PATH make test VARIANT=rail
```

The testbench, the reference model and the
mutants are described in Latina-PMC verification, Epoch-loop reference model
and Latina-PMC mutants. The ports and registers are specified in the
interface specification, and Design review lists the cases found in the
reviews of the plan and the tests that check each fix.

## Measured results

Every figure below was measured by the make target named beside it, on the
current RTL unless the row says otherwise. `make test` figures come from
the named test. The layout figures of each partition are in Layout below,
and no power figure is measured.

| Target (specification) | Measured | Where |
|---|---|---|
| Droop latency exactly 6 cycles from the crossing to the throttle at every affected port, all ports on the same cycle, over 10,000 droops with traffic | Proved from the detector codes to every core port on the front end, sequencer and throttle tree as the top level wires them, both builds, k-induction depth 7 (smtbmc yices), with codes, current trips, warning flags and reset free and the droop and warning settings free under the register rule. In simulation, 10,000 droops over 10^7 cycles gave 26,058 crossings, of which 14,979 raised the level in force and were each seen at every port of their groups exactly 6 cycles after their sample, with warnings, the guardband adaptation, DVFS moves with regulator faults, telemetry, settings writes and event-log reads running. The droop model matched all 131,599 throttle changes | `make formal`, `droop_latency`. `make test VARIANT=rail`, `long_run` |
| A warning trip reaches every affected port exactly 7 cycles after the issue-rate sample that trips, all ports on the same cycle, over 10,000 seeded warnings that raise the level in force, with droops, telemetry, DVFS transitions and register writes running | In the same run, 21,310 warning trips raised the level in force and each was seen at every port of its groups exactly 7 cycles after its sample. 11 trips raised no level and were not counted. Proved in two parts meeting at the warning flag: the unit's averages of sample t at t+2, its flag at t+3 and its trip pulse at t+4 against a model of the specification (`warn_trip`, k-induction depth 4), and a rising flag at every port of its scope at t+4 after the flag and at no other port (`warn_latency`, warning unit, sequencer and tree as the top level wires them, k-induction depth 6) | `make test VARIANT=rail`, `long_run`. `make formal`, `warn_trip` and `warn_latency` |
| The averages, trips, holds, blanking and counters bit-exact against the reference model on every cycle | The droop model predicts every throttle port in every cycle from the issue rates and checks every read of the warning page (settings, flags, averages and counters) and `IRQ_STATUS.WARN_TRIP` at its setup cycle, with no mismatch in the 20 directed warning tests and `warn_step_workload` of both builds. `long_run` (rail) rewrites the warning settings but reads no warning register, so there the model checks the throttle ports only. The averages are seen only through `WARN_AVG` reads and the throttle ports at the top level. The unit bench compares every register stage of the unit with its own model in every cycle (`droop_warn:random_1` made 60.3 million checks) | `make test`, the `warn_*` tests, `long_run`, `droop_warn:*` |
| One warning on a steady full-rate load gives exactly one trip and the channel returns to 0 | One trip (`WARN_COUNT` 1 after the ramp has returned every channel to 0 and the blanking has ended), both builds | `make test`, `warn_steady_one_trip` |
| `lat_droop_warn` under 15,000 cells | 14,944 cells in its own synthesis, routed clean at both corners (see Layout) | `make pnr PART=droop_warn` |
| Every window boundary on its computed cycle over 10^7 cycles | 7,363 boundaries, all on their cycles, with window lengths recommitted during the run | `make test VARIANT=rail`, `long_run` |
| Estimator bit-exact against the reference model on every epoch | 819 epochs (rail) and 774 epochs (ivr), summed over the 28 (rail) and 25 (ivr) tests whose post script compares the estimator (the `ep_*` tests, the `spec_*` epoch tests, `dvfs_traffic`, `dvfs_pll_yield` and `dvfs_devices`), no mismatch, in the `.ci/run` of this release. The epochs of `ep_alloc_reset` are compared as well but not counted here | `make test`, the tests named |
| Long-window average within 2% of the limit inside 40 epochs after a 50 to 100% activity step | 22 epochs in both builds | `make test`, `ep_closed_loop` |
| Fast-window overshoot of at most 5% after the same step | Peak 191,933 mW (rail) and 191,964 mW (ivr) against a 200,000 mW fast limit (-4.0%) | `make test`, `ep_closed_loop` |
| Closed-loop stability of the shipped gains Kp 0x1400, Ki 0x0600 (SciPy, floating-point plant with two epochs of dead time, regulator and PLL times and P-state quantization) | Stable, pole radius at most 0.927 (fast window at plant gain 1, with the targets now 320 cycles after the grant), activity step settling in 20 epochs in both builds | `make test`, `ep_closed_loop` (runs `dv/model/pi_check.py`) |
| A command that enters the throttle tree at t is at every addressed port at t+3 and at no other | Proved, k-induction depth 6, both builds | `make formal`, `thr_tree` |
| The release ramp never skips a level or leaves a level before its dwell | Proved, unbounded (abc pdr), dwell 0 to 4, with the warning flags and settings free, together with the floor rule that no level falls below an active warning floor in scope and the release rule that a release cycle above the floor steps down on the dwell-th release cycle in a row and holds otherwise | `make formal`, `droop_ramp` |
| Frequency never exceeds the VF-table entry for the acknowledged voltage | Proved on `lat_dvfs_core`, k-induction depth 1 (bitwuzla), in each build at its own shape (one regulator with two PLLs in rail, two regulators with one PLL each in ivr) and at two regulators with two PLLs each, with VF-table writes under the register rule that keep the table safe for the bounds held (frequency codes that do not decrease, entry 0 unchanged, and each regulator's code at its low bound at or above the high bounds of its PLLs), and with the timeouts and the gap held at 3, 2 and 2 cycles. Under tables whose codes fall, the bound of the locked frequency is checked in simulation only (`dvfs_vf_falling`, `dvfs_vf_falling_locked`, `dvfs_vf_falling_ivr`, `dvfs_boot_falling`, `ep_vf_falling`) | `make formal`, `dvfs_freq` |
| A PLL request never exceeds the ceiling of its regulator, `min(vf[vlb].fcode, pend)`, whatever the VF table | Proved on `lat_dvfs_core`, k-induction depth 1 (bitwuzla), at the shapes of `dvfs_freq`, with any table that the register rule accepts, falling ones included, and also with table writes taken during a domain error. A code held by an idle engine and a locked frequency can exceed the ceiling after a table write until the next lock, and the proof does not bound them | `make formal`, `dvfs_ceiling` |
| Every regulator request ends in an acknowledge or a timeout within a bound | Proved, unbounded (abc pdr), bound 6T + G cycles, with the timeout and the gap each held at a constant from 0 to 5 | `make formal`, `dvfs_vreq` |
| Each telemetry slot counted exactly once per epoch | Proved, k-induction depth 4. The unit bench also checks every slot of every epoch at the tree's ports over 3,000 random epochs with resets, and with a reset in each cycle around every slot's arrival | `make formal`, `tlm_slot`. `make test`, `tlm_tree:random` and `tlm_tree:boundary` |
| The event log's rewritten entry write behaves like the write before it | Proved on a miter of the two logs, k-induction depth 1 (bitwuzla), with no assumption on the entries' power-up contents. The miter also compares the drop count, so the proof covers the later move of the drop-count clear behind its adder. 83.7 s wall-clock time in the eight-core `.ci/run` of this release | `make equiv` |
| One 400 MHz clock on ASAP7 | rail: 316,502 cells, 39,412.5 um2, worst setup slack +458.8 ps (the estimator's product stage into its dynamic-power accumulator). ivr: 493,243 cells, 60,301.7 um2, worst setup slack +513.3 ps (the allocator front's check window into its candidate flops). Slow corner, before placement, reset fan-out left out, on the present RTL. `make synth` took 12 min 26 s and 1.5 GB (rail) and 19 min 2 s and 2.2 GB (ivr) beside layout runs. Release 1.1 gave rail 273,836 cells at +364.8 ps and ivr 442,532 cells at +477.7 ps. The allocator's partitions, each in the synthesis of its own layout run on the present RTL: rail alloc 26,430, alloc_level 22,044, alloc_ptab 5,157, alloc_rail_price 37,170; ivr alloc 34,197, alloc_level 26,676, alloc_ptab 5,157, alloc_publish 11,900 | `make synth`, `make pnr PART=name` |
| Every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners at 400 MHz | Not met for every partition. With the present SDC, in which the reset and the issue rates have the block inputs' budget, 49 partitions are routed clean on their present synthesizable RTL (rail 32 of 32, counting the shared units, and ivr 17 of 18), each by its own run. Not yet routed: the ivr allocator front (`alloc`), whose global route left +45.4 ps at the slow corner and whose detailed route did not finish within the machine's 24 GB (`target:alloc-front-timing`). No single `make pnr` over all partitions of a build has run, so there is no report-script verdict over a whole build (see Layout and `weakness:pnr-partition-runs`) | `make pnr PART=name` |
| The synthesized netlist passes one top-level test | rail and ivr: `droop_during_vramp` (6-cycle droop latency at every port, checked by the droop model), `ep_random_a` (20 epochs, every result register bit-exact against the reference model, the estimator included), `ep_alloc_reset` (resets around allocator runs, every segment after a reset checked against the model), `warn_steady_one_trip` and `warn_droop_ramp_floor` (the warning floor at every port 7 cycles after its sample and the floor under a droop ramp) pass with the present bench on the netlists of that `make synth` of the present RTL (rail 31,914 and ivr 50,282 flops). `make gls` took 26 min 22 s and 4.2 GB (rail) beside layout runs. In the ivr build its netlist bench build was stopped by the script's memory guard beside layout runs, and `make gls GLS_CHECK=top` passed the tests in 13 min 10 s at 6.4 GB. Release 1.1 passed the same tests on its netlists of both builds | `make gls` |
| The netlist, started from X in Icarus, leaves reset with every control output known | rail and ivr, on the netlists of that `make synth` (rail 31,914 and ivr 50,282 flops): the 11 control output groups known from the reset cycle through 2,048 idle cycles after it, and `o_vreg_code` and `o_pll_code`, which have no reset, known at every port from the first rise of its request and in every cycle in which it is high. An APB read set up in cycle 0 returns known data with PSLVERR low, and a loop run of 5,120 cycles (limits, estimator and allocator tables programmed over APB, telemetry, sensor samples and device acknowledges) reads every result word known from the first result on and sees P-state commands up to P5 at the core ports (rail 292 landings, ivr 283), with the codes of every regulator and PLL port checked from their first request, and only the 2,368 event-log entry flops still X at its end | `make gls` |
| 90% of lines and branches, and the test plan's cover points, counted from the first clock edge out of reset. With the early droop warning and the guardband adaptation, lines and branches stay at 100% in both builds, with cover points for the warning unit, the guardband unit's states and the case of each guardband review finding | rail: lines 2,414 of 2,414, branches 861 of 861, cover points 182 of 182. ivr: lines 2,387 of 2,387, branches 871 of 871, cover points 182 of 182. 279 (rail) and 283 (ivr) points are excluded, each with its reason in `dv/coverage/exclusions.txt`, among them the simulation-only checks. Measured in the eight-core `.ci/run` of the present RTL | `make test COVERAGE=1` |

### Voltage-guardband adaptation

These figures are of the adaptation on the present RTL, which is not yet
released. The targets are those of the feature's plan.

| Target | Measured | Where |
|---|---|---|
| Every cluster's level after every epoch boundary, the period counts and the raise and lower counters bit-exact against the reference model, in both builds | No mismatch in the 19 `gb_*` register and rule tests, checked by the droop model's replay of the guardband unit at every page read, and in the 7 `gb_*` epoch-loop tests, whose levels are compared after every boundary with the same replay (212 boundaries in each build). `long_run` (rail) read and compared the levels after all 9,765 of its boundaries | `make test`, the `gb_*` tests, `long_run` |
| A level decided at a boundary is in the code of every new voltage move started from epoch cycle 646 until the next decision, a domain that is idle, not held and not in error starts at the stated cycle, over at least 1,000 level changes with droops, warnings, telemetry, DVFS transitions and register writes running, retries and recoveries counted apart | `long_run` (rail, seed 31, 10^7 cycles): 8,006 raises and 8,468 lowers, 7,875 new moves each carrying the level in force at its start (5,089 at another level than the move before), 6,187 starts checked at their cycle, 57 retries and 28 recoveries each checked to keep the code of the move it repeats | `make test VARIANT=rail`, `long_run` |
| Droop latency exactly 6 and warning latency exactly 7 in the same run | 14,979 crossings that raised the level in force seen at every port of their groups exactly 6 cycles after their sample, and 21,310 warning trips exactly 7 cycles after theirs | `make test VARIANT=rail`, `long_run` |
| The estimator bit-exact on every epoch with levels moving | 212 epochs in each build over the 7 `gb_*` epoch-loop tests, 525 (rail) and 8,405 (ivr) voltage reports with a change mid-epoch, no mismatch | `make test`, the `gb_*` epoch-loop tests |
| Long window within 2% of the limit inside 40 epochs and fast window at most 5% over, with the adaptation on and clusters at different levels | 23 epochs (rail) and 22 epochs (ivr), fast-window peaks 4.88% and 4.43% under the fast limit, with 36 boundaries of the rail run holding three different cluster levels | `make test`, `gb_closed_loop` |
| `lat_guardband` under 6,000 cells | 3,483 cells in its own synthesis (4,095 after placement), routed clean (see Layout) | `make pnr PART=guardband` |
| The allocator keeps its latency and cell bounds | 320 cycles from the grant in both builds (checked at epoch cycles 325 and 645 by `a_grant_at_schedule` and `a_targets_at_schedule`). Cells in the synthesis of each build's allocator partitions: rail 90,801 (bound 100,000), ivr 77,930 (bound 80,000) | `make test`, `make pnr PNR_STEP=synth` |

As a result and not a target, the first 10^6 cycles of the long run's
stimulus were run with the adaptation on and with a fixed guardband
(`GB_CTRL` 0, `GB_MAX` 3). With the adaptation the mean level was 0.743 and
the clusters crossed 2,733 times per 1,000 epochs. At the fixed `GB_MAX` the
level was 3 and they crossed 2,251 times per 1,000 epochs, because the
detector margin of the bench rises with the guardband
(`long_run_gb_adaptive` and `long_run_gb_fixed`, `make test VARIANT=rail`).
The full `long_run` with the adaptation had a mean level of 0.810 and 2,669
crossings per 1,000 epochs.

The step workload of the early droop warning has no target either.
`warn_step_workload` (`make test`, seed 141) runs one seeded plan of cluster activity steps twice,
with the detector's current-following droop at gain 36, once with warnings
off and once on with their reset settings. Both builds counted 454 droop
crossings with warnings off and 382 with them on, from 497 warning trips
in the second half.

The step of the long limit itself has no target. `ep_limit_step` measures
it. From 160,000 to 120,000 mW the long window is within 2% of the limit in
20 epochs and back up in 20 epochs in both builds, with overshoots of 19.9%
and 14.1% of the step in the rail build and 20.4% and 13.9% in the ivr
build.

`make test COVERAGE=1` in the `.ci/run` of this release ran 224 tests in the
rail build and 210 in the ivr build. All passed except the failing tests
listed as known issues, `spec_reset_first_cycle` in both builds and
`dvfs_boot_vf_rewrite` in the rail build. The mutant step ran 62 rows (55
killed, 5 proved equivalent, 2 waived, none survived), and `make formal
VARIANT=all` passed 34 of 34 proofs and covers. On a fresh clone with an
empty HOME, measured with `/usr/bin/time`, `.ci/run` passed and took:

| Cores | Wall time | CPU seconds | Tests | Proofs and equivalence | Mutants |
|---|---|---|---|---|---|
| 8 | 30 min 0 s | 8,633 | rail and ivr beside the rest, `long_run` 1,510 s | 34 proofs and covers (571 CPU s) and `make equiv` (83 CPU s) | 894 s wall, 2,473 CPU s |
| 2 (`taskset -c 0,1`) | 1 h 4 min 14 s | 7,666 | rail 40 min 38 s, ivr 41 min 41 s, `long_run` 1,479 s | 587 and 69 CPU s, started after the rail tests and done 15 min 5 s later | 1,416 s wall, 2,114 CPU s, started after the rail tests |

Both rows were measured with no other job on the machine. The eight-core
row is of the RTL and tests of release 1.1, and the commits after it in that
release changed documents only. The two-core row is of the commit before it, whose warning
unit carried three more simulation-only assertions, which the flag-table
assertion implies, and an eight-core run of that commit took 25 min 19 s
(7,701 CPU s, `long_run` 1,314 s). Both are inside the CI's limit of 120 minutes. The longest single step is `long_run` under coverage. A machine that is slower per core takes longer in proportion. The Verilator builds go through ccache when it is installed
(`.ci/run` installs it), so the mutant copies reuse the objects of the
modules they do not change, and a unit bench that compiles to the same
objects in both builds is compiled once.

The `.ci/run` of the present RTL ran on a fresh clone with an empty HOME in
38 min 28 s on eight cores (11,249 CPU seconds of user time, `/usr/bin/time`),
beside a netlist bench build for its first 21 minutes and the detailed
route of a layout for its last 29, and passed. Lint, elab, 38 of 38 proofs and covers, the
event-log equivalence and the mutant step (70 rows: 64 killed, 4 proved
equivalent, 2 waived, none survived, 1,167 s wall) passed. In the rail
build 297 of 299 tests passed and the other two are listed known issues
(`spec_reset_first_cycle` and `dvfs_boot_vf_rewrite`). In the ivr build 281 of
282 passed and `spec_reset_first_cycle` is a listed known issue. `long_run`
took 1,536 s under coverage. The run read the RTL, tests and scripts of the
present tree, and the commits after it changed only documents and the known
issues that name no test.

## Layout

`make pnr VARIANT=rail` runs the stock OpenROAD flow on ASAP7 to a routed
layout, one partition after the other, and `make pnr VARIANT=rail
PART=alloc` runs one partition. `PNR_JOBS` runs several side by side and
`PNR_CORES` sets the threads of each. Each partition keeps its flow output in
`build/pnr/<build>/<partition>/`. At the end `syn/pnr_report.py` reads every
partition's reports and prints its cells, area, utilization, worst setup
slack and total negative slack at the slow corner (WC), worst hold slack at
the fast corner (BC), unrouted nets and router DRC count. It fails on a
missing report, an unparsed line or any violation. `make pnr` runs outside
CI.

Neither build fits the flow whole (rail 316,502 and ivr 493,243 cells in
`make synth` of the present RTL, against 40,000), so the flow takes the block unit by unit from
one `syn/config.mk` and one `syn/lat_pmc.sdc`. A partition is the module at
one instance of the build, with the build's parameters, and with its child
instances that are partitions of their own cut away (`syn/partitions.mk`,
`syn/partition.tcl`). The pins of a cut child become ports of the partition,
and a port that only passes an input through, or repeats another port, is
dropped, because that wire runs between two other units. `lat_pmc`,
`lat_dvfs_rail` and `lat_dvfs_ivr` hold no logic of their own beyond their
children.

Every port of a partition is either a port of the block, with the block's
own budget (30% of the period beyond the block), or a wire to another unit.
A wire settles at a fixed fraction of the period, the same at both ends, so
two partitions that meet their budgets meet the period together. The
fractions come from the arrival of each wire in the partitions' own
synthesis: 20% for a wire sent from a flop, later for the wires decoded in
the cycle itself (the APB write strobe at 45%), each fraction with its reason in
the SDC. One fraction comes from a layout instead: the rail build's voltage
terms, which the allocator front selects by each rail's guardband level and
sends to its pricing stage, settle at 40%, because at 30% the front's global
route missed setup on that select. Port delays are timed from the clock at one register of the
partition, so they follow its own tree, and the trees of all partitions are
taken to be balanced to one insertion delay at the block's clock pin. The
reset is timed like any other input after placement. The only exception is
the false path from the regulator and PLL acknowledges into their
synchronizers. The flow repairs hold at the fast corner to 20 ps above zero
(`HOLD_SLACK_MARGIN`), so that the wire the router adds to a repaired path
cannot take it below zero. The ivr throttle tree, whose P-state grant is decoded
from 64 requests between two port budgets, and the allocator fronts
(`alloc`) of both builds also have their setup repaired to 40 ps beyond zero
(`SETUP_SLACK_MARGIN`), for the same reason, and so does the ivr direct
register sub-block (`regs_direct`), whose read value is selected from the
address between two port budgets.

The table lists every partition with the figures of its latest routed
`make pnr` run. Cells are those of the partition's own synthesis. Area, utilization and
slacks (ps) are those of the routed layout, setup at WC and hold at BC. A
result that begins with *Present SDC* comes from a layout of the present
synthesizable RTL with the present `syn/lat_pmc.sdc`. The one other row,
the ivr allocator front, gives the figures of a layout made before the
guardband and before the reset and the issue rates were given the block
inputs' budget, with both timed as wires between units (20% of the period,
250 ps earlier than the present budget allows), and its result says how far
the runs on the present RTL got (`target:alloc-front-timing`).
Simulation-only checks and comments changed after several layouts, which
synthesis does not read.

| Partition | Build | Modules | Parameters | Cells | Area (um2) | Utilization (%) | Setup WC | TNS WC | Hold BC | Unrouted | DRC | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `timebase` | both | lat_timebase |  | 2,393 | 371 | 60.7 | 87.7 | 0.0 | 16.4 | 0 | 0 | Present SDC: clean |
| `droop_fe` | both | lat_droop_fe |  | 3,681 | 625 | 67.7 | 219.9 | 0.0 | 16.0 | 0 | 0 | Present SDC: clean |
| `droop_seq` | both | lat_droop_seq |  | 1,282 | 169 | 37.6 | 220.3 | 0.0 | 18.7 | 0 | 0 | Present SDC: clean, at 35% utilization for its 821 pins (at 55% they did not fit its edge) |
| `droop_warn` | both | lat_droop_warn |  | 14,944 | 1,957 | 58.3 | 192.5 | 0.0 | 17.0 | 0 | 0 | Present SDC: clean, with the same figures as its layout before the issue-rate budget. Its worst path is a flop to the averages' output port |
| `evt_log` | both | lat_evt_log |  | 17,518 | 2,425 | 57.2 | 35.6 | 0.0 | 19.1 | 0 | 0 | Present SDC: clean, laid out from the rail build, with the drop-count clear behind its adder (an earlier layout missed by 141.2 ps with the clear in front of it) |
| `cur_therm` | both | lat_cur_therm |  | 2,047 | 330 | 71.6 | 15.3 | 0.0 | 18.0 | 0 | 0 | Present SDC: clean |
| `tlm_tree` | both | lat_tlm_tree |  | 9,099 | 1,546 | 36.1 | 227.7 | 0.0 | 14.9 | 0 | 0 | Present SDC: clean, laid out from the rail build |
| `limit_avg` | both | lat_limit_avg |  | 2,031 | 241 | 56.9 | 213.9 | 0.0 | 17.3 | 0 | 0 | Present SDC: clean |
| `cap_ctrl` | both | lat_cap_ctrl |  | 9,771 | 1,447 | 63.0 | 220.6 | 0.0 | 15.2 | 0 | 0 | Present SDC: clean, laid out from the rail build |
| `regs_est_weight` | both | lat_regs_est_weight, lat_regs_table |  | 18,449 | 2,739 | 60.9 | 214.8 | 0.0 | 15.3 | 0 | 0 | Present SDC: clean, laid out from the rail build |
| `regs_est_leak` | both | lat_regs_est_leak, lat_regs_table |  | 24,999 | 3,752 | 61.1 | 32.0 | 0.0 | 14.7 | 0 | 0 | Present SDC: clean, laid out from the rail build |
| `sync_vreg` | rail | lat_sync | WIDTH 4 | 16 | 7 | 10.0 | 237.1 | 0.0 | 19.5 | 0 | 0 | Present SDC: clean |
| `sync_pll` | rail | lat_sync | WIDTH 16 | 67 | 23 | 7.7 | 232.1 | 0.0 | 19.6 | 0 | 0 | Present SDC: clean |
| `thr_tree` | rail | lat_thr_tree | NREQ 16 | 2,318 | 400 | 63.1 | 31.2 | 0.0 | 20.1 | 0 | 0 | Present SDC: clean. Its worst path is the reset into the P-state grant (o_ps_gnt, settling at 50%), at +31.2 ps, where its layout with the reset at a unit wire's budget had +110.6 ps on another path |
| `estimator` | rail | lat_estimator, with est_leak cut |  | 21,585 | 2,690 | 21.8 | 233.9 | 0.0 | 14.2 | 0 | 0 | Present SDC: clean, at 20% utilization for its 4,676 pins (at 25% they did not fit its edge), with the same figures as its layout with the reset at a unit wire's budget. Before the guardband the whole estimator gave 31,463 cells, 3,848 um2 and +230.2 ps |
| `regs` | rail | lat_regs, sub-blocks cut |  | 3,181 | 559 | 12.0 | 11.0 | 0.0 | 14.8 | 0 | 0 | Present SDC: clean with the guardband page at 9% utilization for its 2,891 pins (at 11% they did not fit its edge), on its second run. The first, with the window-length check of a write merged with every page's base, missed setup by 78.5 ps on the guardband read value (settling at 78%) into the write-refusal flop, and the length now takes the limits page's base alone. Its worst path is the address's page bits into the event log's read strobe (settling at 42%) |
| `regs_tables` | rail | lat_regs_tables, sub-blocks cut |  | 77 | 32 | 14.2 | 43.6 | 0.0 | 17.7 | 0 | 0 | Present SDC: clean, with the sub-blocks' hit flags settling at 55% |
| `regs_alloc_domain` | rail | lat_regs_alloc_domain, lat_regs_table |  | 2,611 | 377 | 61.7 | 37.8 | 0.0 | 19.4 | 0 | 0 | Present SDC: clean |
| `regs_alloc_bound` | rail | lat_regs_alloc_bound, lat_regs_table |  | 6,927 | 982 | 61.1 | 101.6 | 0.0 | 19.1 | 0 | 0 | Present SDC: clean |
| `regs_alloc_price` | rail | lat_regs_alloc_price, lat_regs_table |  | 6,621 | 992 | 61.0 | 172.2 | 0.0 | 16.1 | 0 | 0 | Present SDC: clean, with its hit and read-only flags settling at 55% |
| `regs_direct` | rail | lat_regs_direct |  | 5,390 | 831 | 67.0 | 31.2 | 0.0 | 16.7 | 0 | 0 | Present SDC: clean, with the VF lock at its VF table, the write strobe at 45%, the write value at 50% and the error clears at 65%. Its worst path is the address to the read value (settling at 70%) |
| `regs_limits` | both | lat_regs_limits |  | 6,767 | 990 | 61.0 | 61.4 | 0.0 | 19.4 | 0 | 0 | Present SDC: clean, laid out from the rail build, with its write strobe at 45% and write value at 50% |
| `regs_evt` | rail | lat_regs_evt |  | 445 | 81 | 26.9 | 16.9 | 0.0 | 20.5 | 0 | 0 | Present SDC: clean, with the clear settling at 55% and the write strobe at 45% |
| `guardband` | both | lat_guardband |  | 3,483 | 470 | 60.5 | 218.8 | 0.0 | 16.4 | 0 | 0 | Present SDC: clean, on the present RTL, with the same figures as its layout before the reset budget (4,095 cells after placement) |
| `regs_gb` | rail | lat_regs_gb |  | 22,481 | 3,132 | 60.0 | 145.3 | 0.0 | 13.8 | 0 | 0 | Present SDC: clean |
| `est_leak` | rail | lat_est_leak |  | 16,795 | 1,951 | 60.4 | 231.4 | 0.0 | 19.6 | 0 | 0 | Present SDC: clean (the estimator's leakage path, split off when the guardband scale took the ivr estimator past 40,000 cells) |
| `regs_warn` | both | lat_regs_warn |  | 8,253 | 1,134 | 60.3 | 50.7 | 0.0 | 18.6 | 0 | 0 | Present SDC: clean, laid out from the rail build, with its read value settling at 78%. An earlier run with the read value at 70% missed by 16.0 ps (TNS -27.1) on the address to the read value, which is still its worst path |
| `alloc` | rail | lat_alloc_rail with 4 quantizer lanes, lat_alloc_publish and lat_alloc_promote, with level, ptab and rail_price cut |  | 26,430 | 3,377 | 23.4 | 24.5 | 0.0 | 17.4 | 0 | 0 | Present SDC: clean on its third run, at 21% utilization for its 5,050 pins (at 35% they did not fit its edge), with the voltage terms to alloc_rail_price settling at 40% and setup repaired to 40 ps beyond zero. Its first global route, with the terms at 30%, left -78.8 ps on the guardband level's select of the squared-voltage table between two port budgets, and its detailed route was killed at the machine's memory limit. With the terms at 40% the second left +0.5 ps on the trial P-states to alloc_rail_price, and that run was stopped before its detailed route. The third, with the setup repair, left +3.1 ps on the grant into the level search's start and routed with a 13.7 GB peak in its detailed route |
| `alloc_level` | rail | lat_alloc_level, lat_alloc_sum | N 16, LANES 16 | 22,044 | 2,813 | 57.7 | 221.6 | 0.0 | 16.0 | 0 | 0 | Present SDC: clean |
| `alloc_ptab` | rail | lat_alloc_ptab |  | 5,157 | 1,140 | 35.9 | 205.9 | 0.0 | 15.8 | 0 | 0 | Present SDC: clean on the present RTL with the guardband levels, at 28% utilization for its 2,317 pins (at 32% and 40% they did not fit its edge). The price table has no parameters since it took the guardband levels and is the same module in both builds, with the same figures |
| `alloc_rail_price` | rail | lat_alloc_rail_price |  | 37,170 | 4,465 | 56.7 | 201.6 | 0.0 | 13.5 | 0 | 0 | Present SDC: clean, with the voltage terms from the allocator front settling at 40%. Its detailed route peaked at 10.9 GB with six threads |
| `dvfs` | rail | lat_dvfs_rail, lat_dvfs_core, lat_dvfs_vdom, lat_dvfs_fdom, lat_dvfs_hs | NVD 4, FPV 4 | 27,309 | 3,138 | 55.9 | 98.2 | 0.0 | 15.4 | 0 | 0 | Present SDC: clean on the present RTL, with the start logic rebuilt for timing and the codes held through a reset. The first layout with the guardband levels, before that rebuild, missed setup by 48.0 ps (TNS -1,292.2) on the boot P-state setting into the PLL handshake counters |
| `sync_vreg` | ivr | lat_sync | WIDTH 64 | 270 | 100 | 7.5 | 233.2 | 0.0 | 19.4 | 0 | 0 | Present SDC: clean |
| `sync_pll` | ivr | lat_sync | WIDTH 64 | 270 | 100 | 7.5 | 233.2 | 0.0 | 19.4 | 0 | 0 | Present SDC: clean |
| `thr_tree` | ivr | lat_thr_tree | NREQ 64 | 3,982 | 652 | 23.4 | 22.9 | 0.0 | 18.9 | 0 | 0 | Present SDC: clean, with setup repaired to 40 ps beyond zero. Its worst path is the reset into the P-state grant (o_ps_gnt, settling at 50%), at +22.9 ps. Its first layout before that margin missed by 12.4 ps on the P-state grant from 64 requests |
| `estimator` | ivr | lat_estimator |  | 24,583 | 3,097 | 12.6 | 227.7 | 0.0 | 15.1 | 0 | 0 | Present SDC: clean, with the leakage path cut, at 11% utilization for its 6,536 pins (at 14% its die edge held 5,900 places for them). Before the guardband the estimator with its leakage path inside gave 34,703 cells, 4,308 um2 and +235.0 ps |
| `est_leak` | ivr | lat_est_leak |  | 17,491 | 2,036 | 46.4 | 218.3 | 0.0 | 17.5 | 0 | 0 | Present SDC: clean, at 42% utilization for its 2,833 pins (at 55% and 44% they did not fit its edge) |
| `regs` | ivr | lat_regs, sub-blocks cut |  | 3,474 | 648 | 6.9 | 3.0 | 0.0 | 13.8 | 0 | 0 | Present SDC: clean with the guardband page on its second run, with 3.0 ps of setup to spare. The first missed setup by 165.9 ps (TNS -471.9) on the same path as the rail build's first run. Its worst path is the address's page bits into the event log's read strobe (settling at 42%) |
| `regs_tables` | ivr | lat_regs_tables, sub-blocks cut |  | 77 | 32 | 14.2 | 41.0 | 0.0 | 16.6 | 0 | 0 | Present SDC: clean, with the sub-blocks' hit flags settling at 55% |
| `regs_alloc_domain` | ivr | lat_regs_alloc_domain, lat_regs_table |  | 9,426 | 1,408 | 60.8 | 16.0 | 0.0 | 15.2 | 0 | 0 | Present SDC: clean |
| `regs_alloc_bound` | ivr | lat_regs_alloc_bound, lat_regs_table |  | 26,762 | 3,748 | 60.5 | 109.5 | 0.0 | 17.5 | 0 | 0 | Present SDC: clean |
| `regs_alloc_price` | ivr | lat_regs_alloc_price, lat_regs_table |  | 7,228 | 1,036 | 61.0 | 204.1 | 0.0 | 18.4 | 0 | 0 | Present SDC: clean, with its hit and read-only flags settling at 55% |
| `regs_direct` | ivr | lat_regs_direct |  | 7,095 | 1,031 | 48.0 | 32.7 | 0.0 | 19.4 | 0 | 0 | Present SDC: clean on its second run, with setup repaired to 40 ps beyond zero. The first, without that margin, missed by 5.6 ps (TNS -9.1) on the address into the read value (settling at 70%), which is still its worst path |
| `regs_gb` | ivr | lat_regs_gb |  | 22,872 | 3,118 | 59.3 | 127.6 | 0.0 | 15.3 | 0 | 0 | Present SDC: clean |
| `regs_evt` | ivr | lat_regs_evt |  | 445 | 81 | 26.9 | 16.9 | 0.0 | 20.5 | 0 | 0 | Present SDC: clean, the same figures as in the rail build |
| `alloc` | ivr | lat_alloc_ivr with 8 quantizer lanes, with level, ptab and publish cut |  | 33,576 | 4,374 | 17.0 | 8.8 | 0.0 | 10.6 | 0 | 0 | Not yet routed on the present RTL with the present SDC. The figures are of its layout with the reset at a unit wire's budget, on the RTL before the guardband, with setup repaired to 40 ps beyond zero (clean, worst path the check flag from alloc_publish into the increment flops). With the guardband levels (34,534 cells, 8,432 pins, laid out at 9% utilization because at 15% and 10% its pins did not fit its edge) the global route left -66.9 ps at the slow corner, after the same repair, on the check flag from alloc_publish (settling at 20%) through the pricing lanes' selects into a candidate flop. On the present RTL, which times the check phase with its own counter (34,197 cells), the global route left +45.4 ps, flop to flop. Both detailed routes were killed by the machine's out-of-memory killer, the second at a 24.3 GB peak with six threads and no other job. A third, resumed from the same global route with two threads, reached its first optimization pass at 22.3 GB and was stopped unfinished to free the memory for the netlist tests |
| `alloc_level` | ivr | lat_alloc_level, lat_alloc_sum | N 64, LANES 16 | 26,676 | 3,939 | 51.4 | 172.2 | 0.0 | 14.5 | 0 | 0 | Present SDC: clean, at 45% utilization for its pins |
| `alloc_ptab` | ivr | lat_alloc_ptab |  | 5,157 | 1,140 | 35.9 | 205.9 | 0.0 | 15.8 | 0 | 0 | Present SDC: clean, the same module and figures as in the rail build, at 28% utilization (at 55% its pins did not fit its edge) |
| `alloc_publish` | ivr | lat_alloc_publish, lat_alloc_promote | LANES 16 | 11,900 | 1,826 | 52.0 | 84.6 | 0.0 | 16.5 | 0 | 0 | Present SDC: clean, at 45% utilization for its pins, with the run start settling at 40% |
| `dvfs` | ivr | lat_dvfs_core, lat_dvfs_vdom, lat_dvfs_fdom, lat_dvfs_hs (lat_dvfs_ivr holds no logic) | NVD 16 of 64, FPV 1 | 49,892 | 5,825 | 55.8 | 96.4 | 0.0 | 16.3 | 0 | 0 | Present SDC: clean on the present RTL, its detailed route resumed with four threads (14.6 GB peak) from the global route of an earlier run on the same RTL, whose first detailed route had been killed at the machine's memory limit. An earlier layout, with the error clears at 85%, missed setup by 197.9 ps on the clear into the handshake counters |

## Known issues

Every known issue (failing test, feature not yet built, missed target or
weakness) has one line in `dv/known_issues.txt`.
