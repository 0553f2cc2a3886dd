# Latina-PMC

Latina-PMC is a droop-response and power-capping controller for a 64-core
server processor. A droop detector that crosses its trip code throttles
every affected core port on the same cycle, exactly six cycles later. Once
every 1,024-cycle epoch the block estimates the chip's power from core event
counts, averages it over three windows, runs a PI loop against three power
limits, four rail-current limits and sixteen thermal limits, shares the
granted budget out among the cores and moves their voltage and frequency in
a safe order. It runs on one 400 MHz clock and is written in SystemVerilog.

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
  i_cur_sample -> lat_cur_therm --trip-^               ^             P-state, epoch
  i_therm_code ->       |                              | P-state commands
                        v                              |
  i_tlm_data --> lat_tlm_tree --> lat_estimator --> lat_limit_avg --> lat_cap_ctrl
                                                                         |
                 regulators, PLLs <-- lat_dvfs_{rail,ivr} <-- lat_alloc_{rail,ivr}
```

## Builds

| | rail | ivr |
|---|---|---|
| Voltage domains | 4 shared rails | 64 per-core regulators |
| Frequency and allocation domains | 16 clusters | 64 cores |
| File list | `rtl/lat_pmc_rail.f` | `rtl/lat_pmc_ivr.f` |

The estimator, limits, droop path and trees are the same in both builds.
Only the allocator and the DVFS sequencer differ.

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
  pricing at the rail voltage.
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

## Running

| Command | What it does |
|---|---|
| `make test VARIANT=rail` | Builds and runs every unit and top-level test of the rail build under Verilator |
| `make test VARIANT=ivr` | The same for the ivr build |
| `make test VARIANT=rail COVERAGE=1` | Runs the same test list with line, branch and cover-point coverage and fails below 90 percent of any of them (`make coverage` is the same) |
| `make lint VARIANT=rail` | Verilator `-Wall` and slang `-Weverything` on the whole build |
| `make elab VARIANT=rail` | Yosys reads the whole build and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal VARIANT=ivr` | Runs the SymbiYosys proofs |
| `make mutants VARIANT=rail UNITS="droop dvfs"` | Applies each mutant row of the build, or of the named units (`dv/mutants/mutants.tsv`), to a copy of the RTL and runs its test or its eqy proof. `SKIP="ID ..."` leaves rows out and lists them |
| `make synth VARIANT=rail` | Synthesizes the full build with the OpenROAD flow on ASAP7 (`syn/config.mk`, `syn/lat_pmc.sdc`) and prints cells, area, worst setup slack and the ten worst paths at the slow corner |
| `make pnr VARIANT=rail` | Lays out every partition of the build with the OpenROAD flow on ASAP7 and checks the figures of each (see Layout). `PART=name` runs one partition |
| `make gls VARIANT=rail` | Runs the gate-level checks on the netlist of `make synth`: top-level tests under Verilator and a reset from X in Icarus (`dv/README.md`, Gate-level checks) |

`.ci/run` installs SciPy and runs lint, elab and formal, `make test
COVERAGE=1` for both builds (the instrumented run is the test run) and the
mutant rows of both builds. `make synth`, `make pnr` and `make gls` run
outside CI.
The flows expect Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys and eqy with yices, OpenROAD-flow-scripts with the ASAP7 platform
and Python 3.11 with NumPy and SciPy. The testbench and the reference model
are described in `dv/README.md` and `dv/model/README.md`, and the mutants in
`dv/mutants/README.md`. The ports and registers are specified in
`doc/interface.rst`, and `doc/design_review.rst` lists the cases found in
the reviews of the plan and the tests that cover them.

## Measured results

Every figure below was measured on the current RTL by the make target named
beside it. `make test` figures come from the named test, and the flows that
would give layout, post-placement timing or power figures (`make pnr`) do
not exist yet.

| Target (specification) | Measured | Where |
|---|---|---|
| Droop latency exactly 6 cycles from the crossing to the throttle at every affected port, all ports on the same cycle, over 10,000 droops with traffic | 10,000 droops over 10^7 cycles gave 27,821 crossings and 33,947 throttle changes, every one at its expected cycle at every port, with DVFS, telemetry, settings writes and event-log reads running | `make test VARIANT=rail`, `long_run` |
| Every window boundary on its computed cycle over 10^7 cycles | 7,465 boundaries, all on their cycles, with window lengths recommitted during the run | `make test VARIANT=rail`, `long_run` |
| Estimator bit-exact against the reference model on every epoch | 466 epochs (rail) and 424 epochs (ivr) compared, no mismatch | `make test`, `ep_*` tests |
| Long-window average within 2% of the limit inside 40 epochs after a 50 to 100% activity step | 22 epochs in both builds | `make test`, `ep_closed_loop` |
| Fast-window overshoot of at most 5% after the same step | Peak 191,933 mW (rail) and 191,963 mW (ivr) against a 200,000 mW fast limit (-4.0%) | `make test`, `ep_closed_loop` |
| Closed-loop stability of the shipped gains Kp 0x1400, Ki 0x0600 (SciPy, floating-point plant with two epochs of dead time, regulator and PLL times and P-state quantization) | Stable, pole radius at most 0.911, activity step settling in 20 epochs in both builds | `make test`, `ep_closed_loop` (runs `dv/model/pi_check.py`) |
| A command that enters the throttle tree at t is at every addressed port at t+3 and at no other | Proved, k-induction depth 6, both builds | `make formal`, `thr_tree` |
| The release ramp never skips a level or leaves a level before its dwell | Proved, unbounded (abc pdr), dwell 0 to 4 | `make formal`, `droop_ramp` |
| Frequency never exceeds the VF-table entry for the acknowledged voltage | Proved on `lat_dvfs_core`, k-induction depth 1 (bitwuzla), one regulator with two PLLs (rail) and two regulators with one PLL each (ivr), with VF-table writes under the register rule | `make formal`, `dvfs_freq` |
| Every regulator request ends in an acknowledge or a timeout within a bound | Proved, unbounded (abc pdr), bound 6T + G cycles | `make formal`, `dvfs_vreq` |
| Each telemetry slot counted exactly once per epoch | Proved, k-induction depth 4 | `make formal`, `tlm_slot` |
| One 400 MHz clock on ASAP7 | rail: 288,757 cells, 35,404 um2, worst setup slack +443.5 ps. ivr: 643,728 cells, 74,777 um2, worst setup slack +421.2 ps. Slow corner, before placement, reset fan-out left out | `make synth` |
| 90% of lines and branches, and the test plan's cover points | rail: lines 1,885 of 1,885, branches 681 of 681, cover points 123 of 123. ivr: lines 1,791 of 1,791, branches 661 of 661, cover points 122 of 123 (`c_pll_yield_to_vreg` is not hit). 42 (rail) and 40 (ivr) points are excluded, each with its reason in `dv/coverage/exclusions.txt` | `make test COVERAGE=1` |

The step of the long limit itself has no target. `ep_limit_step` measures
it: from 160,000 to 120,000 mW the long window is within 2% of the limit in
20 epochs (rail and ivr), and back up in 21 (rail) and 20 (ivr) epochs, with
overshoots of 19.8% and 13.8% of the step in the rail build.

`make test COVERAGE=1` in `.ci/run` ran 107 tests in the rail build and 100
in the ivr build, all passing. On a fresh clone with an empty HOME,
`.ci/run` took 34 minutes 16 seconds on six cores (`taskset -c 2-7`, 8,495
CPU seconds), measured with `/usr/bin/time`. On two cores (`taskset -c 0,1`)
it took 1 hour 16 minutes 34 seconds (8,891 CPU seconds). That run left out
mutant M44, whose proof joined CI afterwards and takes about 270 CPU seconds,
and its mutants had ended 20 minutes before its tests. For its first 38
minutes the six-core run used the other cores. The longest single item is
the rail build's `long_run` under coverage (1,153 s on six cores).

## Known issues

Every known issue (failing test, feature not yet built, missed target or
weakness) has one line in `dv/known_issues.txt`.
