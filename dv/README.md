# Latina-PMC verification

The testbench runs under Verilator. `make test VARIANT=rail` (or `ivr`) calls
`dv/run_tests.py`, which builds the top-level bench and every unit bench of
that build, runs their tests in parallel and prints one line per test.

## Running tests

```
python3 dv/run_tests.py --variant rail|ivr [--jobs N] [--filter REGEX]
                        [--build-dir DIR] [--build-jobs N] [--list] [--no-build]
                        [--rtl-filelist FILE] [--coverage] [--gls]
                        [--timeout-scale N] [--build-only]
```

| Option | Meaning |
|---|---|
| `--variant` | Build to test. The ivr build compiles with `+define+LAT_VARIANT_IVR` |
| `--jobs` | Job slots shared by builds and simulations (default `nproc`). The top-level bench builds first, and a bench's tests start as soon as it is built, longest wall-clock limit first |
| `--build-jobs` | Verilator build threads per bench, and link-time optimisation jobs of the top-level bench (default 2) |
| `--filter` | Regular expression on the test name (unit tests are named `<unit>:<test>`) |
| `--build-dir` | Build folder, `build/<variant>` by default |
| `--list` | Print the selected tests and stop |
| `--no-build` | Reuse the binaries already in the build folder |
| `--rtl-filelist` | Design file list instead of `rtl/lat_pmc_<variant>.f` |
| `--coverage` | Build with coverage and the cover points, and write `coverage.dat` per test |
| `--gls` | Gate-level run of the top-level tests on the design of `--rtl-filelist`, with `LAT_GLS` defined (see Gate-level checks) |
| `--timeout-scale` | Multiply every test's wall-clock limit |
| `--build-only` | Build the benches of the selected tests and stop |

Each test prints `PASS`, `FAIL` or `KNOWN` with its name, build, seed and
run time. The line before the last gives the number of known issues that
failed, and the last line is exactly `N passed, M failed`. The exit status
is non-zero when M is above zero or no test ran.

A test passes only when the simulation exits 0, prints `TEST PASSED`,
prints no `TEST FAILED`, `%Error`, `%Fatal` or assertion failure, ends
within its wall-clock limit (600 s unless the manifest sets `timeout=`),
and its pre and post scripts exit 0. A build error, a missing file, an
unparsed manifest line, a crash or a time-out is a failure.

When ccache is installed, every Verilator build compiles through it, with
the cache in `build/ccache` of the checkout (`LAT_CCACHE_DIR` moves it).
Paths are hashed relative to the tree being built, so the mutant copies,
which differ from the base in one line, reuse the objects of every
unchanged module. The unit benches compile each generated file on its own
for that reason. The first line of a run says whether the cache is used.

Several unit benches (`tlm_tree`, `thr_tree`, `droop` and `promote`, for
example) compile to the same objects in the rail and ivr builds. A run
therefore locks each unit bench it builds in `build/claims/` of the
checkout, and another run of the same checkout that reaches a locked bench
builds its other benches or runs its ready tests first. When it comes back
to that bench, the objects are in the cache. This is what makes the rail
and ivr runs of `.ci/run`, which start together, compile those benches
once.

Logs are kept in the build folder:

| Path | Contents |
|---|---|
| `top/build.log`, `unit/<unit>/build.log` | Verilator build output, ending with the wall-clock and CPU time of the build |
| `top/gen/` | Register package and test dispatch generated from the sources |
| `cases/<test>/sim.log` | Simulation output of a top-level test, ending with its wall-clock and CPU time |
| `cases/<test>/bench.log` | Event log of the bench (see below) |
| `cases/<test>/pre.log`, `post.log` | Output of the test's scripts |
| `unit/<unit>/cases/<test>/sim.log` | Simulation output of a unit test |

## Coverage

`make test VARIANT=rail COVERAGE=1` (or `make coverage VARIANT=rail`, and
`ivr` likewise) builds every bench with Verilator line and user coverage into
`build/<variant>_cov`, runs the whole test list there with `--coverage`, and then calls `dv/coverage/cov_report.py` on the result.
Every test writes `coverage.dat` into its case folder. The report adds up the
design's own points (files under `rtl/`) over all tests and prints one line
per unit and three closing figures:

| Figure | Counted over |
|---|---|
| `line` | Source lines of the RTL with at least one executed block |
| `branch` | Arms of every `if` (taken or not), `case` item and `?:` in the RTL |
| `cover` | Cover properties of `dv/cover/lat_cover_bind.sv` |

The line and branch figures must each be at least 90 percent, and every cover
point must be hit. The target also fails when a test of
the list left no coverage file, when a line of a coverage file cannot be
parsed, and when an exclusion no longer matches the RTL. The test verdicts
are printed as in `make test`, and a failing test fails the target as well.
The uncovered lines and branches and the cover points that were never hit
are written to `build/<variant>_cov/holes.txt`. A cover point that was never
hit is a hole in the tests. To see the counts beside the source, you can run
`verilator_coverage --annotate <dir> <coverage.dat files>`.

The bench, test and generated files are left out of the count by
`dv/coverage/coverage.vlt`. Exclusions of RTL lines are kept in
`dv/coverage/exclusions.txt`, one a line with its reason:

```
<file or pattern> | <line number or block> | <source text> | <rail, ivr or any> | <reason>
```

A numbered entry must still hold the source text on that line, so an edit
that moves the line makes the target fail until the entry is updated. A
`block` entry takes each line equal to the source text through its matching
`` `endif `` or `endfunction`. A coverage point is excluded when every line
it stands for is excluded, so naming the lines of one `else` arm leaves its
`if` arm counted. An entry that excludes nothing fails the target. Exclude
only code that cannot be reached, such as the checker code under
`` `ifndef SYNTHESIS ``, a constant function or the default arm of a full
case.

Code that is reachable in operation is never excluded, even when the test
list cannot reach it in simulation time. The carry into the upper half of
the timebase, for example, first happens after 2^32 cycles, so the
`timebase` unit bench moves the timebase and both windows forward by a
multiple of 16 epochs and checks every cycle across the carry.

### Exclusions

Every entry of `dv/coverage/exclusions.txt` was read together with the RTL
lines it names.

| Entry | Build | Verdict |
|---|---|---|
| `` `ifndef SYNTHESIS `` blocks of every RTL file | any | Unreachable in the chip. Every block holds only checker flops, restated conditions and assertions |
| `sum_stages` (`lat_alloc_level`), `stage_total` (`lat_alloc_sum`) | any | Constant functions, evaluated only at elaboration |
| `lat_alloc_level` row selects | rail | Unreachable, `BEATS` is 1 in the rail build, so both row selects are the constant 0. Verilator settles the block once before reset and never runs it again. The ivr build streams four beats and counts the block |
| `lat_alloc_promote` single-lane pointer arm | any | Unreachable, both builds walk on 4 or 16 lanes |
| `lat_alloc_rail` default phase arm | rail | Unreachable, the register is reset and loaded only with the five named phases |
| `lat_alloc_ivr` default phase arm | ivr | Unreachable, the register is reset and loaded only with the four named phases |
| `lat_alloc_ivr` row levels of the price table | ivr | Constant, each row's level is its row number. Verilator settles the block once before reset and never runs it again |
| `lat_alloc_publish` default phase arm | any | Unreachable, the register is reset and loaded only with the five named phases |
| `lat_alloc_publish` floor-sum saturation | rail | Unreachable, 16 floors of at most 65,535 mW sum to 1,048,560, below the 20-bit maximum of 1,048,575. The ivr build sums 64 floors and counts this arm |
| `lat_alloc_sum` guards of a partial group | any | Unreachable, the one instance adds the 16 lanes of the level search, so every group of four at every stage is full |
| `lat_dvfs_hs` default state arm | any | Unreachable after reset, the register is reset and loaded only with the six named states. Verilator credited it from the random flop values before the first reset edge, so it is excluded rather than counted as covered |
| `lat_dvfs_core` cluster or core addressing arm | rail, ivr | Unreachable in the build named, `PS_MODE` is a constant of the build and the other build counts the arm |

### Cover points

The cover points are written as cover properties in modules that are bound
to the RTL modules from `dv/cover/lat_cover_bind.sv`, so no RTL file carries
them. The runner compiles the file into the top-level bench and every unit
bench of a coverage build, and the report adds the hits of all of them. A
point counts once per module, over every instance of it. A state point is
written so that the reset sequence alone does not hit it (Gap is counted
when entered from another state, Low with a request held, Idle when entered
from Fall).

The walk points of the promotion count only enabled walks. A walk stops at
the first candidate, in walk order, whose prefix exceeds the remainder, and
`c_walk_stop_first_beat` and `c_walk_stop_last_beat` count the beat that
holds that candidate. `c_walk_row_open` counts a walk with candidates whose
pointer opens a row (p mod LANES = 0). Such a walk cannot stop in its last
beat, because every lane of that beat is masked. `c_last_bit_rejected`
counts a level search that drops trial bit 0.

A guardband level point counts a cluster whose level changes to that level at
a boundary, so level 0 is counted only on a way down. `c_gb_severe_after_cross`
counts a severe flag first set in a tripped cycle after the crossing cycle of
the same trip, the deepening droop of finding G5. `c_gb_cross_on_clear` and
`c_gb_severe_on_clear` count a crossing or a severe trip in a boundary cycle
that clears the count, so it starts the next count. `c_gb_domain_mixed`
counts a regulator whose clusters are at different levels, and exists only in
the rail build, where four clusters share a regulator.

The allocator points are counted at the grant. `c_alloc_gb_acked_above`
counts a domain whose acknowledged level is above its decided level, so it is
priced at the acknowledged one (finding G1). The estimator points are counted
on each accepted beat and compare the levels of the old and new pairs of the
core's domain. A regulator move counts as new when it is neither the boot nor
a recovery. `c_vreg_gb_retry_old_level` counts the rise of a retry's request, which
keeps the move's code, and `c_vreg_gb_recovery_old_level` the start of a
recovery, each while the level of the move differs from the level target
loaded since (finding G3). `c_vreg_gb_move` counts a new move at a level above
0 (finding G4). The other half of G4, that a move alone crosses no
threshold, depends on the bench's detector model and is checked by
`gb_detector_traffic`, not by a cover point.

`c_alloc_check_promoted_gb` exists only in the ivr build. It counts a check
beat of the allocator in which a present lane at a level above 0 is priced at
a promoted P-state that differs from its quantized one.

| Plan item | Module | Cover points |
|---|---|---|
| Droop levels | `lat_droop_seq_cover` | `c_level_1` to `c_level_7` |
| Release ramp | `lat_droop_seq_cover` | `c_release_step`, `c_release_to_zero`, `c_release_zero_dwell`, `c_trip_in_ramp`, `c_escalate` |
| Trip sources | `lat_droop_seq_cover`, `lat_cur_therm_cover` | `c_trip_droop_only`, `c_trip_current_only`, `c_trip_both`, `c_scope_group`, `c_cur_hold`, `c_cur_release`, `c_therm_over` |
| Tree modes | `lat_thr_tree_cover` | `c_mode_core`, `c_mode_cluster`, `c_mode_group`, `c_mode_bcast`, `c_contention`, `c_throttle_with_pstate` |
| Telemetry slot absence and errors | `lat_tlm_tree_cover` | `c_beat_absent`, `c_beat_missing`, `c_beat_out_of_slot` |
| Capping clamps and saturation | `lat_cap_ctrl_cover` | `c_sat_hi`, `c_sat_lo`, `c_antiwindup_hold`, `c_integ_clamp_hi`, `c_integ_clamp_lo`, `c_no_limit_bound`, `c_floor_above_max` |
| Allocator floors and ceilings | `lat_alloc_level_cover`, `lat_alloc_top_cover` | `c_floor_held`, `c_ceiling_held`, `c_domain_absent`, `c_floor_limit` |
| Allocator level search | `lat_alloc_level_cover` | `c_last_bit_rejected` |
| Allocator promotion | `lat_alloc_promote_cover` | `c_promote_some`, `c_promote_all`, `c_promote_none`, `c_promote_exact`, `c_promote_negative` |
| Allocator promotion walk | `lat_alloc_promote_cover` | `c_walk_row_open`, `c_walk_stop_first_beat`, `c_walk_stop_last_beat` |
| DVFS handshake states | `lat_dvfs_hs_cover` | `c_state_gap`, `c_state_low`, `c_state_idle`, `c_state_rise`, `c_state_fall`, `c_state_err`, `c_start_ack_high`, `c_retry_rise`, `c_retry_after_fall` |
| DVFS faults of either port | `lat_dvfs_hs_cover` | `c_timeout_rise`, `c_timeout_fall`, `c_timeout_low`, `c_timeout_low_unrequested`, `c_retry`, `c_retry_fails`, `c_error_cleared`, `c_clear_ignored`, `c_ack_in_gap`, `c_unexpected_ack`, `c_unexpected_once` |
| Regulator faults and request choices | `lat_dvfs_vreg_cover` | `c_vreg_timeout_rise`, `c_vreg_timeout_fall`, `c_vreg_timeout_low`, `c_vreg_error`, `c_vreg_error_in_boot`, `c_vreg_error_cleared`, `c_vreg_unexpected`, `c_vreg_boot_start`, `c_vreg_fresh_start`, `c_vreg_raise`, `c_vreg_lower`, `c_vreg_wait_fit`, `c_vreg_wait_epoch`, `c_vreg_ack_last_cycle` |
| PLL faults and request choices | `lat_dvfs_pll_cover` | `c_pll_timeout_rise`, `c_pll_timeout_fall`, `c_pll_timeout_low`, `c_pll_error`, `c_pll_error_in_boot`, `c_pll_error_cleared`, `c_pll_unexpected`, `c_pll_boot_start`, `c_pll_fresh_start`, `c_pll_raise`, `c_pll_lower`, `c_pll_wait_voltage`, `c_pll_yield_to_vreg`, `c_pll_wait_command`, `c_pll_lock_in_grant` |
| Commit timing against the boundaries | `lat_regs_cover` | `c_commit_before_epoch`, `c_commit_on_epoch`, `c_commit_after_epoch` and the same for `short` and `long`, `c_commit_while_pending`, `c_commit_on_pending_boundary` |
| Event log full and drops | `lat_evt_log_cover`, `lat_regs_evt_cover` | `c_evt_full`, `c_evt_drop`, `c_evt_drop_with_pop`, `c_evt_drop_partial`, `c_evt_drop_on_clear`, `c_evt_drop_saturated`, `c_evt_multi_write`, `c_evt_pop_last`, `c_evt_read_empty` |
| Early droop warning | `lat_droop_warn_cover` | `c_warn_trip`, `c_warn_trip_hold_zero`, `c_warn_rearm_after_hold`, `c_warn_release_rise_zero`, `c_warn_release_disable`, `c_warn_blanked_rise`, `c_warn_blank_end_trip`, `c_warn_hit`, `c_warn_unwarned`, `c_warn_credit_taken`, `c_warn_same_sample`, `c_warn_average_full`, `c_warn_shift_change` |
| Locks | `lat_regs_evt_cover`, `lat_regs_cover` | `c_lock_drp`, `c_lock_ct`, `c_lock_lim`, `c_lock_cap`, `c_lock_est`, `c_lock_alloc`, `c_lock_dvfs`, `c_write_locked`, `c_commit_locked`, `c_vf_write_domain_error` |
| Guardband levels | `lat_guardband_cover` | `c_gb_level_0` to `c_gb_level_3`, `c_gb_domain_mixed` |
| Guardband raises | `lat_guardband_cover` | `c_gb_count_raise`, `c_gb_severe_raise`, `c_gb_severe_after_cross`, `c_gb_raise_at_max` |
| Guardband lowers | `lat_guardband_cover` | `c_gb_calm_reached`, `c_gb_lower`, `c_gb_calm_lost` |
| Guardband limits and enable | `lat_guardband_cover` | `c_gb_clamp_down`, `c_gb_clamp_up`, `c_gb_min_above_max`, `c_gb_enable_off`, `c_gb_enable_off_to_max` |
| Guardband period and boundary cycle | `lat_guardband_cover` | `c_gb_period_end_raise`, `c_gb_period_end_no_raise`, `c_gb_period_one`, `c_gb_period_256`, `c_gb_cross_on_boundary`, `c_gb_cross_on_clear`, `c_gb_severe_on_clear`, `c_gb_count_saturated` |
| Guardband settings and counters | `lat_regs_gb_cover` | `c_gb_step_taken`, `c_gb_step_refused_enable`, `c_gb_step_refused_busy`, `c_gb_counter_clear_on_pulse` |
| Guardband pricing (G1) | `lat_alloc_gb_cover` | `c_alloc_gb_acked_above`, `c_alloc_gb_decided_above`, `c_alloc_gb_mixed` |
| Check pricing of promoted P-states | `lat_alloc_check_cover` | `c_alloc_check_promoted_gb` |
| Guardband in the estimator (G2) | `lat_estimator_gb_cover` | `c_est_gb_level_change`, `c_est_gb_level_only`, `c_est_gb_level_and_index`, `c_est_gb_level_held` |
| Guardband in regulator moves (G3, G4) | `lat_dvfs_vreg_gb_cover` | `c_vreg_gb_move`, `c_vreg_gb_level_only_raise`, `c_vreg_gb_level_only_lower`, `c_vreg_gb_code_saturated`, `c_vreg_gb_retry_old_level`, `c_vreg_gb_recovery_old_level` |
| Severe flag after the crossing (G5) | `lat_guardband_cover` | `c_gb_severe_after_cross` |

## Known issues

`dv/known_issues.txt` is the block's one list of known issues. A line
`<test-name> <rail|ivr|any> <reason>` names a test that is known to fail. A
listed test still runs. When it fails it is printed as `KNOWN` and kept out
of the failure count, and when it passes it is printed as a pass with a
note. Lines whose first word starts with `feature:`, `target:` or
`weakness:` record a feature not yet built, a missed target or a known
weakness, and the runner passes over them.

## Top-level tests

Every `dv/tests/top/*.tests` file is a manifest with one test a line:

```
<name> variants=rail,ivr seed=<n> [+plusarg ...] [pre=<script>] [post=<script>] [timeout=<s>] [class=<class>]
```

The runner starts the bench with `+TEST=<class>` (the name unless `class=`
gives another), `+SEED=<n>`, `+CASE_DIR=<dir>`, `+verilator+rand+reset+2`
and `+verilator+seed+<n>`, so every flop starts from a seeded random value.
A test class lives in `dv/tests/top/test_<class>.svh` and is declared as
`class test_<class> extends lat_test_base;`. The runner finds the files
itself and generates the include file and the `+TEST` dispatch in the build
folder. Files whose name ends in `_base.svh` are included first, so a
shared helper class can live in one, and a `virtual class` is never
dispatched.

A `pre` or `post` script is a Python file, run from the repository root as

```
python3 <script> --variant <v> --seed <n> --case-dir <dir> --test <name>
```

The pre script runs before the simulation and can write stimulus and
expected traces into the case folder, which the test reads through
`env.case_dir`. The post script runs after the simulation and checks
`bench.log`. A non-zero exit of either fails the test.

The register header is parsed by the runner. Python scripts can import the
same parser:

```python
sys.path.insert(0, "dv")
from run_tests import parse_regs_header
macros, registers = parse_regs_header(variant="rail")
registers["DRP_THRESH"]  # addr, count, stride, reset (list), access, class, bits
```

## Writing a test

```systemverilog
class test_example extends lat_test_base;
  virtual function void configure();   // before the clock starts
    env.adc.enable = 0;
  endfunction

  virtual task run();                   // after reset has been released
    logic [31:0] value;
    write("DRP_RELEASE_DWELL", 96);
    read("DRP_THRESH", value, 5);
    env.wait_cycles(100);
    check_eq("threshold", value, reset_value("DRP_THRESH", 5));
  endtask
endclass
```

The bench top creates the environment, calls `configure()`, starts the
clock with reset held for 8 cycles, waits for the first cycle after reset,
calls `run()` and prints the verdict. A test fails when it has logged an
error through `error()` or a check, or when a monitor has.

### lat_test_base

| Member | Use |
|---|---|
| `env` | The environment below |
| `configure()`, `run()` | Overridden by the test |
| `error(text)`, `note(text)` | Log an error or a progress line with the current tick |
| `check_eq(what, seen, expected)` | Error when the two differ |
| `write(name, data, element = 0, expect_error = 0)` | APB write by register name, checks `PSLVERR` against `expect_error` |
| `read(name, data, element = 0)` | APB read by register name, error on `PSLVERR` |
| `reset_value(name, element = 0)` | Reset value from the header |

### lat_env

| Member | Use |
|---|---|
| `tick` | Bench cycle, counted from the start of the simulation, never reset |
| `cycle` | Timebase cycle, 0 in the first cycle with `i_rst_n` high |
| `in_reset` | `i_rst_n` is low in this tick |
| `wait_cycles(n)`, `wait_tick(t)`, `wait_epoch_cycle(e)` | Waits, returning at a falling edge after the cycle has been processed |
| `reset(n)` | Hold reset for n cycles from the next tick and wait for cycle 0 |
| `reset_at(t, n)` | Schedule reset in ticks t to t+n-1 without waiting |
| `apb` | APB agent |
| `detector` | Detector models |
| `cores` | Core models (telemetry, power, thermal, gating) |
| `vreg`, `pll` | Regulator and PLL models |
| `adc` | Rail-current sampler |
| `ports` | Port monitor counters |
| `safety` | DVFS safety monitor (VF table copy and counts) |
| `log` | Event log, `log.line(text)` adds a line |
| `max_ticks` | Cycle watchdog, 2,000,000 unless `+MAX_TICKS=` sets it |
| `log_codes`, `log_ports`, `log_plant`, `log_current`, `log_therm`, `log_rates` | Event log switches |
| `therm_enable`, `therm_period` | Thermal sensor traffic |
| `check_epoch` | Check `o_core_epoch` at epoch cycle 3 on all cores |
| `expect_thr(t, g, level, must_change = 1)` | Check every core of group g at a level in tick t, and with `must_change` that its update bit is high there |
| `hooks` | Queue of `lat_hook` objects whose `cycle(env)` runs every tick after the port monitor |
| `handshake_checks`, `vchanges` | Counts of the regulator and PLL port checks |

Every cycle the environment samples the ports at the falling edge, then
advances every model and drives the inputs of the same cycle. Inputs driven
in tick t are sampled by the design at the rising edge that ends tick t,
and an output seen in tick t is its value in that cycle. Reset changes only
at these points, so a reset scheduled for tick t holds `i_rst_n` low for the
whole of cycle t.

### APB agent

`env.apb.write(addr, data, slverr, strb = 4'hf, prot = -1)` and
`env.apb.read(addr, data, slverr, prot = -1)` run one transfer. The setup
phase is the next tick after the call, the access phase the tick after
that, and an idle tick follows. `prot = -1` uses `default_prot` (3'b001,
privileged). The agent samples `o_pready`, `o_prdata` and `o_pslverr` just
before the rising edge. Transfers from parallel threads are serialized. The
completion tick of a transfer is its access-phase tick (`last_tick`), so a
direct setting written in tick t applies from tick t+1. Both tasks take an
optional `setup_tick` that places the setup phase in an exact tick, and
`burst_read(addr, count, setup_tick, values, setups)` reads back to back,
one setup phase every other tick, and `read_list(addrs, setup_tick, values, errors, setups)`
does the same over a list of addresses. When reset falls in the access phase the
agent drops the transfer, logs `ABORT` and sets `last_aborted`. With
`hold_through_reset` set, the agent instead keeps `PSEL` and `PENABLE` high in
every reset cycle, logs `HELD` for each, counts them in `last_held_cycles` and
completes the transfer in cycle 0. The agent
fails the test when `o_pready` stays low for 64 cycles, is high in a reset
cycle, or the response has X.

### Models

| Model | Knobs |
|---|---|
| `detector` | `nominal[k]` (48), `noise_amp` (1), `noise_hold` (16), `noise_common`, `force_at(tick, k, code)` (code -1 releases), `add_droop(droop_t)`, `random_droop(start, clusters, max_depth)`, `current_gain` (0, off), `current_fast_tau` (16), `current_slow_tau` (128), `volt_gain` (0.0, off) |
| `cores` | `activity[c]` (permille, 500, counted every cycle), `gated[c]`, `skip_beat[c][b]` (one-shot missing beat), `env.schedule_oos_beat(c, tick)`, `emit_enable`, `log_beats`, thermal constants, `rate_enable` (1), `rate_forced[c]` (-1), `rate_lag` (2), `set_cluster_activity(k, value)`, `force_cluster_rate(k, value)` (value -1 releases) |
| `vreg` | `slew_cycles` (4 cycles a code, taken by each move when its request rises), `ack_latency` (8), `drop_latency` (3), `boot_vcode` (voltage code of entry 0 of the reset table), `fault[d]`, `fault_extra[d]`, `volt_code[d]` (plant voltage, kept through reset and raised to `boot_vcode` while reset is low) |
| `pll` | `lock_cycles` (20), `drop_latency` (2), `fault[f]`, `fault_extra[f]`, `freq_code[f]` |
| `adc` | `period` (400), `phase[r]`, `forced[r]`, `forced_value[r]`, `enable` (periodic samples), `sample_at(tick, r, value)`, `amps_per_lsb` |

A droop (`droop_t`) falls by one code every `slope` cycles to `depth`
below nominal, holds for `hold` cycles, recovers over `recover` cycles and
then rings `ring_count` times with `ring_amp` halving each period of
`ring_period` cycles.

Faults of a regulator or PLL (`fault_e`): `FAULT_LATE` adds `fault_extra`
cycles to the acknowledge, `FAULT_MISSING` never acknowledges,
`FAULT_STUCK_HIGH` never drops the acknowledge, `FAULT_HELD_THROUGH_RESET`
holds the acknowledge high through every reset and `fault_extra` cycles
after it, and `FAULT_ACK_AFTER_WITHDRAW` completes a withdrawn request and
raises the acknowledge `fault_extra` cycles after each withdrawal. A
withdrawn move otherwise stops where it is, as the DVFS device rules allow.

Reset is a fall of every request. A regulator or PLL gives up the request
that reset dropped, also while `FAULT_HELD_THROUGH_RESET` holds its
acknowledge, and every regulator leaves reset at `boot_vcode` or above.

Each regulator and PLL model also sees its request through a two-flop
synchronizer of its own, as a device in another clock domain does, so its
view of the request is the port request of two cycles before. In every
cycle in which that view is high, the model samples the code at the port.
It fails the test when a sample differs from the code it took in the first
cycle of that view, and the error names the cycle, the device and both
codes. After every fall, a reset included, the view stays high for two
cycles in which the port request is already low, so the code must hold
there too. The acknowledge, slew, lock, drop and abort of the model still
follow the request at the port, so the synchronizer moves no cycle that a
test counts from the port. `code_samples` counts the samples and
`late_samples` those taken with the port request already low.

A core counts event e of an epoch as the sum over the cycles since the
previous strobe of activity times its PLL frequency code, times (e + 1),
over 65,536, plus a seeded 0 to 7, saturated at 16 bits.

Each core drives `i_issue_rate` in every cycle from its activity and its
throttle level, as `(15 * activity * (8 - level)) / 8000` in integers
(15 at 1,000 permille and level 0, 3 at 250). The level is the core's
`o_core_thr_level` seen `rate_lag` cycles earlier, so a throttle change seen
in tick t reaches the rate driven in tick t + `rate_lag`. Levels of reset
cycles count as 0, every rate is 0 in reset, and the first `rate_lag`
cycles after a reset use level 0. A value of 0 to 15 in `rate_forced[c]`
drives that rate whatever the activity and level, and -1 returns the core to
the model. With `rate_enable` at 0 every core that is not forced drives 0. A
gated core keeps driving its rate, and the design counts it as 0.

With `current_gain` above 0 the detector adds a droop that follows the rise
of each cluster's current. The current of a cluster is the sum of the rates
of its ungated cores driven in the previous tick (0 to 60). The bench keeps
a fast and a slow average of it in real numbers, each moving by the
difference over its time constant every cycle (`current_fast_tau` and
`current_slow_tau` cycles). Both load the current in the first cycle after a
reset. The droop depth in code units is `current_gain * (fast - slow) / 60`
rounded down, 0 when the current falls, and it is subtracted from the
nominal code like a droop event. The detector codes of every existing test
are unchanged, because the default gain is 0.

With `volt_gain` above 0 the detector code of a cluster measures its
voltage margin. The bench adds `volt_gain` times the margin, rounded down,
to the code. The margin of a voltage domain is its acknowledged regulator
code minus the table code of the acknowledged P-state. A cluster takes the
margin of its rail in the rail build and the smallest margin of its four
cores in the ivr build. The bench finds the P-state when the regulator
acknowledges, from the VF table and the last `GB_STEP` written without
`PSLVERR` (0 from every reset): it is the P-state whose code at a level of
0 to 3 gives the acknowledged code. Where several do, the P-state
acknowledged before is kept if it is one of them, else the one with the
smallest margin, and the choice is counted. A code that no P-state gives
is an error while the gain is on. The margin is the same at every
P-state and rises only with the guardband, so a P-state move alone leaves
the code where it was. With `GB_STEP` at 0 every margin is 0, and the
default gain of 0 leaves the codes of every existing test unchanged. The
core power already follows the square of the regulator voltage, which
settles at the acknowledged code and so carries the guardband.

A step-workload test should set `current_gain` to 36. A step of a cluster
from 250 to 1,000 permille raises its current from 12 to 60, and with that
gain the droop reaches 18 codes, which crosses the reset trip code 0x20
from the nominal 48 under the default noise of one code. With warnings on at
the reset settings (level 2), the warning of the step reaches the ports
seven cycles after it, the rates fall to 11 per core two cycles later, and
the droop peaks at 12 codes. The gain was measured on the rail build with
one cluster stepped at a time, 1,500 cycles at each activity, 64 steps and
seed 31, in a calibration run that is not a committed test, so no make
target repeats the table below.

| `current_gain` | Steps that cross, warnings off | Steps that cross, warnings on |
|---|---|---|
| 32 | 59 | 0 |
| 36 | 64 | 0 |
| 40 | 64 | 0 |
| 44 | 64 | 54 |

The plant maps codes to physical values for the power model: 0.3 V plus
4 mV per voltage code and 20 MHz per frequency code. Core power follows
activity, V squared and frequency plus a temperature-dependent leakage
(refreshed every 64 cycles in `power_mw`), each
cluster has a first-order thermal model, rail current is the rail's power
over its voltage at 50 mA per current code, and thermal codes are 0.25
degrees per step, sent every `therm_period` cycles.

### Monitors

The regulator and PLL port checks fail a test when a request rises while
the acknowledge at the port was high three cycles before (so the sequencer
cannot have seen it low), when a code changes while requested, and when a
regulator completes two voltage changes that take effect in one epoch.

The port monitor checks that `o_core_thr_update` is high exactly when a
core's level changes, that every level is 0 in the first cycle after reset,
and that `o_core_epoch` is high on all 64 cores at epoch cycle 3 and never
elsewhere. The DVFS safety monitor checks in every cycle that no PLL model
may run above the highest VF-table frequency whose voltage is at or below
the lowest voltage its regulator model may be at. It tracks VF-table writes
that complete without `PSLVERR` and goes back to the reset table in the
first cycle of every reset. A PLL may run at any frequency from a reset to
its first lock, and the PLL model keeps the frequency it had before the
reset, so in that time the monitor checks only the code of a request raised
since the reset. From the first lock on it checks the highest frequency the
PLL may run at.

## Event log

`bench.log` has one event a line, with the tick as the second field. An
input line (`DRP`, `CUR`, `IR`, `PG`) gives the value driven in its tick, so
the design samples it at the rising edge that ends the tick. That value is
the sample of the timebase cycle equal to the tick minus the tick of the
last `RST ... 1` line.

| Line | Meaning |
|---|---|
| `RST <tick> <0/1>` | Reset low from this tick, or the first tick with reset high (cycle 0) |
| `DRP <tick> <k>:<code> ...` | Detector codes that changed in this tick |
| `THR <tick> <64 digits>` | Throttle level of cores 0 to 63 when any changed, and at cycle 0 |
| `PS <tick> <mask> <64 hex digits>` | P-state update mask (hex, core 0 in bit 0) and codes of cores 0 to 63 |
| `EP <tick> <mask>` | Epoch strobe mask |
| `WR <tick> <addr> <data> <strb> <prot> <err>` | Completed APB write (hex address and data) |
| `RD <tick> <addr> <data> <prot> <err>` | Completed APB read |
| `CUR <tick> <rail> <sample>` | Rail-current sample driven in this tick |
| `THM <tick> <cluster> <code>` | Thermal code driven in this tick (when `log_therm`) |
| `TLM <tick> <core> <beat> <data>` | Telemetry beat driven in this tick (when `cores.log_beats`, beat 9 is out of slot) |
| `VREG <tick> <d> <req> <code> <ack> <volt>` | Regulator port change, with the plant voltage code |
| `PLL <tick> <f> <req> <code> <ack> <freq>` | PLL port change, with the highest frequency code it may run at |
| `ABORT <tick> <addr>` | APB transfer dropped because reset rose in its access phase |
| `HELD <tick> <addr>` | Access phase held in a reset cycle by an agent with `hold_through_reset` set |
| `EVR <tick> <addr> <data> <err>` | Read of an event-log register or `IRQ_STATUS`, with the tick of its setup phase |
| `IR <tick> <64 hex digits>` | Issue rates driven in this tick, core 0 first, at every change and in cycle 0 (when `log_rates`) |
| `PG <tick> <mask>` | `i_core_pg` driven in this tick (hex, core 0 in bit 0), at every change and in cycle 0 (when `log_rates`) |
| `IRQ <tick> <0/1>` | `o_irq` in cycle 0 and at every change (when a test adds a `lat_irq_logger` hook) |
| `MARK <tick> <text>` | Test progress |
| `END <tick>` | Last tick of the test |
| `ERROR <tick> <text>` | A failed check |

## Register, droop and DVFS tests

These tests are listed in `dv/tests/top/base.tests`.

| Test | Checks |
|---|---|
| `reg_reset` | Every register element against its reset value in the header |
| `reg_access` | Random writes with byte strobes, every refused transfer with no state change, shadow writes while pending, zero window lengths, VF-table writes while enabled or busy |
| `commit_window` | `LIM_LONG_MW = 250000` with `LIM_COMMIT` switching exactly at the long boundary, short and epoch groups, a commit completing on the boundary cycle, a committed length moving the next boundary |
| `commit_long_boundary` | `LIM_LONG_MW` committed with the access phase one cycle before the first long boundary applies on it, and one committed one cycle after the second long boundary applies at the third, with `LIM_PENDING` following the short and long groups |
| `table_random`, `table_random_s72` | Ten segments, each after a reset of 1 to 6 cycles, of random reads and writes with random data, strobes, protection and address bits [1:0]. Every fourth segment runs two to three times as long, so that the long window reaches its boundaries. The traffic covers every LIM and CAP setting, the estimator scales, `ALLOC_MANUAL`, `CAP_GAIN`, `EST_WEIGHT`, `EST_LEAK`, the allocator domain tables, `ALLOC_TARGET`, `ALLOC_PCOEF`, `ALLOC_VSQ` and `DVFS_VF`, the first, last and next word of each, and every unmapped word between them. Window lengths are mostly 1 to 5 epochs, and some writes are a second write with partial strobes to a setting whose shadow is not yet committed. `LIM_COMMIT` is written at random, transfers (window reads among them) are placed in the cycles around every epoch boundary, some segments set lock bits, some transfers are set up in the last reset cycle or in cycle 0, and settings are written after each sweep so that the next reset finds uncommitted shadows. Privileged `DVFS_VF` writes and `DVFS_STATUS` reads are placed in the last cycle of the sequencer's start-up gap after each reset (busy in cycles 0 to 300) and in the first after it. Every third segment enables the sequencer for 500 to 2,500 cycles, and random `DVFS_VF` writes go on after it, so a taken entry can leave a locked PLL above its regulator's ceiling. The DVFS safety monitor is off, because the random tables are not safe for the plant. `dv/model/table_check.py` replays the log through its own map, taken from the register tables of the specification and compared with the header. It keeps a shadow and an active copy of every setting, merges the strobes into the shadow and clears both at reset, and it checks every read, `PSLVERR`, `LIM_PENDING`, the window boundary words (which read `T` in the two cycles after a boundary `T`) and the domain error words. It predicts `DVFS_STATUS` and the refusal of a `DVFS_VF` write from `DVFS_CTRL`, the start-up gap and the regulator and PLL ports in the log. A request or acknowledge high at a port means busy, and every port low for NF + 8 cycles means idle. In between, only the sequencer knows whether a P-state command still waits, so the design's answer to a `DVFS_VF` write is taken there and a `DVFS_STATUS` read there is not compared. It also checks that a request rises only after a cycle in which `DVFS_CTRL.ENABLE` is in force. A read returns the active copy, so every read of a setting whose shadow differs checks that rule. `ALLOC_TARGET` and `ALLOC_FLOOR_SUM_MW` are checked against the manual targets and floor sum of the epoch. A read of them set up from epoch cycle 645 to 699 may return the old or the new value, but never the old after the new. The model does not predict the target of an automatic epoch, and a second read of it is only compared with the first. The script also fails when the run drove too little of the stimulus, such as a table element never read back with a committed value other than its reset value, or too few reads of a value committed from a partial merge over an uncommitted shadow |
| `tlm_status_clear` | Missing beats of cores 3, 12, 40 and 47 and out-of-slot valids of cores 9, 20, 33 and 57 in one epoch set exactly those bits of `TLM_MISSING_LO`/`_HI` and `TLM_OOS_LO`/`_HI` and both `IRQ_STATUS` bits. Single-bit clears, writes of zeros and of ones in unstrobed lanes leave the other bits, and all ones clears the rest |
| `build_id` | `BUILD_ID` against the pre script's word and the header entry, served with any protection, refused writes of every privilege, strobe and data with zero read data, reads set up in cycles 0 to 6 after resets placed in the access phase of a `BUILD_ID` read under DVFS and droop traffic (the droop model checks the ports) |
| `reset_traffic` | Reset in the access phase of a write, with handshakes in flight and mid-epoch, a refused transfer whose setup phase is in reset, a transfer in cycle 0, telemetry and the request gap after reset |
| `pstate_cmd_reset` | Reset in every cycle from 2 to NF+8 cycles after the boot PLL lock, so in each P-state command's grant cycle, the three cycles after it and its landing, and again 2 to 12 cycles after the first lock towards a target. Every lock lands once at its own cores, every domain returns to P0 and its boot state, and the targets land afterwards |
| `dvfs_boot_low` | Reset, `DVFS_BOOT_PSTATE = 8` written in the request gap with every regulator at the P0 voltage, then DVFS enabled. No PLL runs above the frequency of its regulator's voltage, and every domain ends at its boot state |
| `dvfs_boot_held` | The same boot with every regulator leaving reset at the P-state 8 voltage (`vreg.boot_vcode`) |
| `dvfs_reset_table_boot8`, `dvfs_reset_table_boot0` | A written VF table with the reset voltages and every frequency one P-state up (0xFF at P15), every domain run at P15 by manual targets, then a reset with every PLL above what the reset table allows at its voltage. After the reset the boot P-state is written in the request gap. Every PLL's first request rises in cycle `DVFS_REQ_GAP + 2` at the boot P-state of the reset table if it fits the P0 ceiling and at P0 otherwise, each regulator requests the boot voltage four cycles after the last lock of its PLLs seen at the port, a PLL that booted at P0 requests the boot P-state four cycles after its regulator's acknowledge, and every domain, core P-state, `DVFS_FIDX` and `DVFS_VIDX` ends at the boot P-state before the first targets. The safety monitor must flag nothing after the reset |
| `dvfs_vf_falling`, `dvfs_vf_falling_locked`, `dvfs_vf_falling_ivr` | A written VF table whose frequency code falls from P2 (0x60) to P3 (0x50) while its voltage code rises, regulator 0 moved from P2 to P3 by manual targets with its acknowledge 2,500 cycles late, and PLL 0 sent back to P2 while the regulator moves. In `dvfs_vf_falling` (rail) PLL 0 is late by 2,500 cycles too, so its request is still high when the regulator acknowledges, and in `dvfs_vf_falling_locked` (rail, `+PLL_LATE=0`) it locks first. In the rail build PLL 0 goes to P0 and PLL 1, on the same regulator, to P3 to move the regulator. `dvfs_vf_falling_ivr` (`+MIDDLE=3`) sends PLL 0 itself to P3 instead, because each ivr regulator has one PLL. Once the regulator reads P3 in `DVFS_VIDX`, every PLL's frequency must be at most the frequency code of its regulator's acknowledged entry |
| `dvfs_boot_falling` | Rail build. A written VF table whose frequency code falls from P0 to P1, every manual target at P1 and the sequencer enabled with PLL 1 late by 1,000 cycles. `DVFS_BOOT_PSTATE = 1` is written 200 cycles after the enable, when PLLs 0, 2 and 3 have locked at P0 and PLL 1 still locks at P0. Regulator 0 must then request again, and after six epochs `DVFS_VIDX(0)` and `DVFS_FIDX` of its four PLLs must read 1 |
| `droop_directed` | Latency 6 on every cluster in both scopes, the `DRP_THRESH[5] = 0x2A` and `DRP_RELEASE_DWELL = 96` case, re-arm at the trip code plus one, escalation, trips during the release ramp, the filter, threshold writes on a crossing |
| `droop_rand_*` | Seeded droop waveforms with threshold writes around crossings, current trips and DVFS traffic, filter and scope fixed or changing |
| `cur_limit` | Throttle 4 cycles after the Nth over-limit sample, release through the ramp, a droop on a held rail |
| `dvfs_normal`, `dvfs_reg_timeout_twice`, `dvfs_reg_ack_after_withdraw`, `dvfs_reg_held_through_reset`, `dvfs_reg_stuck_high`, `dvfs_pll_lock_timeout`, `dvfs_pll_stuck_high`, `dvfs_late_ack_after_reset`, `dvfs_vf_write_busy` | Normal operation with a droop during a voltage ramp, both timeouts then error, interrupt, clear and recovery, acknowledges after each withdrawal, held through reset, stuck high, PLL lock timeout, a late acknowledge after reset, a VF-table write while busy |
| `dvfs_err_clear` | Regulators 1 and 2 never acknowledge, so each fails at its second timeout in Rise, and regulator 0 holds its acknowledge, so after a clear it fails at its second timeout in Low. The domain of regulator 3 and the last PLL are committed to P-state 2. The last PLL locks its boot request and then never acknowledges, so its raise fails in Rise. Regulator 3 and its first PLL keep their acknowledge up for 150 cycles after each request falls, inside the abort time, so they fail at their second timeout in Fall with the P2 codes, and that PLL then holds its acknowledge and fails in Low. In 27 rounds a clear of the failing engine has its access phase one cycle before the second timeout or in it, where it has no effect and the flag rises, or in the first error cycle, where the flag is high for one cycle and still sets `DVFS_ERR`, for regulators and PLLs in Rise, Fall and Low. A zero and a one in a lane without strobe are written in the first error cycle, `DVFS_ERR` is cleared in its set cycle (it stays set) and in the cycle after (it clears while the flag stays high), and one engine is cleared in the cycle in which another fails. Each result is read in the next cycle. `dvfs_clear_check.py` replays every handshake through the engines of `dvfs_ref.py` and compares every error-word and `IRQ_STATUS` read with them, and `o_irq` in every cycle. It fails when a clear case is missing in a phase, or when no clear in a timeout cycle meets a regulator and a PLL whose last request is above P-state 0 |
| `dvfs_phase_writes` | `DVFS_VREG_TIMEOUT`, `DVFS_PLL_TIMEOUT` and `DVFS_REQ_GAP` written inside a phase, in four stretches from reset: the Rise and the Gaps of a regulator that never acknowledges, the Fall of a PLL that drops its acknowledge 150 cycles late, the Low of a PLL that holds its acknowledge through reset, and the reset gap. A value is raised, lowered above the cycles already spent, lowered to or below them, raised in force in the last cycle of the old value, or written with its access phase in that last cycle. `+BELOW` names the phases (`rise`, `gap`, `fall`, `low` and `reset`) that take the writes below the cycles already spent, and in the others such a write is placed at half its value instead. `dvfs_phase_check.py` replays every engine of `dvfs_ref.py`, which ends each phase in the first cycle whose count reaches the value in force in that cycle, compares every request rise and fall with it, and checks that every boot request of a PLL and every first request after a clear rises in the first Idle cycle. It fails unless each case is placed and its phase end is seen at a port |
| `dvfs_phase_writes_rise_below` | The same with `rise` added to `+BELOW`, so the regulator timeout is also lowered below the cycles already spent in Rise and the request must fall at the end of the first cycle of the new value |
| `long_run` | 10,000 seeded droops in 10^7 cycles with traffic, every window boundary on its computed cycle, the event log drained at random boundaries and the PLL ports logged (rail only, 611 s under coverage in the latest eight-core `.ci/run` before the warnings were added, and 1,292 s with them, 642 s of simulation and 650 s of droop model, on a machine shared with other runs). Warnings are enabled with a random level of 1 to 7, scope and rise codes. A cluster steps from its own low activity to full activity for 100 to 600 cycles, one step every 200 to 1,000 cycles, when every group in the warning scope has been at level 0 at the ports for longer than the blanking count. The warning settings are rewritten at random every 20,000 to 60,000 cycles, and warnings are switched off for 100 to 2,000 cycles now and then. `long_run_check.py` runs the droop model and fails when fewer warning trips (`+WARNINGS`, 10,000) or droop crossings (`+EVENTS`) raised the level in force than planned, or when fewer such raises were timed at the ports. With seed 31, 16,293 steps gave 21,357 warning trips that raised the level in force and 8 that raised none, and 15,354 of the 27,807 droop crossings raised it, in the run before the guardband was added. The run also moves the guardband levels and checks every regulator move, as described under Guardband in the long run |
| `warn_step_workload` | The same seeded step workload twice, with a reset between: every cluster alternates between its own low activity (100 to 600 permille) and full activity for 150,000 cycles, under the current-following droop at gain 36 and no detector noise. Warnings are off in the first half and on with their reset settings in the second. Each half drains the event log every 200 cycles and counts its crossings as the entries read plus the drop count. With warnings off, `WARN_COUNT`, `WARN_HIT` and `IRQ_STATUS.WARN_TRIP` must stay 0 and `DRP_UNWARNED` must equal the crossings of each cluster. With warnings on, the half must see a trip and `IRQ_STATUS.WARN_TRIP`, and no cluster may have more hits than trips or more unwarned and hit crossings than crossings. Either half fails when it saw no crossing. The test prints `step workload: crossings warnings off N, warnings on M`. `+GAIN=` sets another gain. With seed 141 both builds counted 454 crossings with warnings off and 382 with them on, from the same 2,990 activity changes in each half and 497 trips in the second |
| `evt_log_single` | One crossing at a time on every cluster, a pop in the third cycle after the crossing and an empty read in the second |
| `evt_log_burst_ringing` | All 16 clusters crossing in one cycle and re-tripping two and four cycles later, with no pop, a pop in the third cycle and a drain as the burst arrives |
| `evt_log_overflow` | 40 crossings with slow pops, the exact drop count and one overflow interrupt, a drop in the cycle of a drop-count clear or of an `IRQ_STATUS` clear, and the count saturating at 0xFFFF |
| `evt_log_pop_push_full` | A pop and a crossing in the same cycle at a full log, a pop one cycle before the write of two crossings, back-to-back pops racing crossings |
| `evt_log_empty_read` | Reads of the empty log after reset and after a pop, with the holding register kept, back to back and racing a crossing |
| `evt_log_reset_traffic` | Reset with crossings in flight and in reset, a crossing held through reset logged at cycle 0, a pop aborted by reset, reads in cycle 0 and set up in reset |
| `evt_log_drop_clear` | Writes to `DRP_EVENT_DROPPED` of zero, all ones and random data with no, some and all strobes, with the access phase one cycle before, in and one cycle after the write cycle of 1, 3 or 16 drops, and in cycles without drops. The count is read in the cycle after each clear and again later. An unprivileged write in a write cycle keeps the count, and a write cycle with two entries written and three dropped is cleared. `IRQ_STATUS.EVT_OVERFLOW` is cleared one cycle before, in and one cycle after a write cycle, and written with lane 1 off. The count saturates at exactly 0xFFFF and from below, and a saturated count is cleared before, in and after a write cycle and without drops. The droop model checks every read and `o_irq` |
| `lock_groups` | Each of the 7 groups locked and written at its first and last element (`PSLVERR`, no change, reads served), the other groups still writable, `LIM_COMMIT` refused under `LOCK.LIM` only, refused shadow writes absent after a commit |
| `lock_commit` | A commit pending when `LOCK.LIM` and `LOCK.CAP` are set still lands at its epoch and long boundaries, a locked `CAP` shadow applied by an unlocked commit, a lock written in the boundary cycle |
| `lock_write_zero` | Writing 0 or a set bit leaves `LOCK` unchanged, bits accumulate, lane 0 strobe, unprivileged write, unimplemented bits |
| `lock_status_usable` | `IRQ_ENABLE`, every W1C register, `LOCK` and the event log usable while all 7 bits are set |
| `lock_reset` | Reset clears every bit, with a locked-group write and a `LOCK` read in cycle 0 and a `LOCK` write set up in reset |
| `lock_vf_domain_error` | `DVFS_VF` writes refused while a regulator is in error with DVFS disabled and idle, and served after the clear |
| `result_timing` | Every epoch result register read one cycle either side of its update cycle in alternate epochs, against the values read at epoch cycle 900 of the same and the previous epoch, with the fast limit binding alone and the activity moved every epoch. Each value must change in its update cycle and hold until the next one |
| `reset_io` | Every output other than `o_vreg_code` and `o_pll_code` is 0 in every reset cycle after the first reset edge, with throttle levels, P-states, requests and `o_irq` raised before the reset. Detector codes, current and thermal samples and telemetry sent during reset load nothing. A code held through the release is the sample of cycle 0 and reaches the ports in cycle 6, and the droop model checks every port |
| `ct_timing` | `CT_CUR_LATEST` and `CT_THERM_LATEST` from the cycle after their sample, trip and release counts of 0 taken as 1, a sample equal to the limit not over, a trip count lowered below the count already reached, an over sample that restarts a release, a current trip at `CT_CUR_LEVEL` 0 and `CT_THERM_OVER` after limit writes and new codes. The droop model checks every port |
| `win_live` | The short and long boundary words read with setup phases two cycles apart around each boundary T. The next boundary still reads T in T + 1 and T + 2 and moves in T + 3, and a length committed before a boundary sets the distance to the next one |
| `droop_ramp_writes` | `DRP_RELEASE_DWELL` lowered below the count already reached in a level, a `DRP_SCOPE` write that brings a tripped cluster into scope during a ramp, and a trip code of 63 with re-arm 0, each written in the tick before the first sample it applies to. The droop model checks every port |
| `apb_bus_cycles` | 1,500 transfers driven straight on the bus, 40 percent of them set up in the cycle after the last access phase and the rest after one to four idle cycles: reads and writes of `IRQ_ENABLE` with random strobes, shadow writes and reads of `ALLOC_WEIGHT`, reads of `ID`, `LIM_PENDING` and `LIM_COMMIT`, writes to read-only registers, unprivileged reads and writes and reads and writes of every unmapped word, with random address bits [1:0] and protection. A reset of one to three cycles every 150 transfers lands on setup phases, access phases and idle cycles. Just before every rising edge `o_pready` must equal `PSEL & PENABLE` outside reset and be low in reset, `o_prdata` must be zero in every idle and setup cycle, in every served write's access phase and in every access phase that answers `PSLVERR`, and `o_pslverr` must be low outside access phases. Each served read must return the value of the register map, and each access phase `PSLVERR` as the refusal table gives it. The test fails when any kind of cycle or transfer is too rare |
| `spec_apb_reset_hold` | Nine transfers whose access phase is cycle 0: writes and reads of `IRQ_ENABLE`, reads of `ID` and a write of `LOCK`, set up in the last reset cycle, set up in an earlier reset cycle and held with `PSEL` and `PENABLE` high into cycle 0, or set up before the reset and held through it. Each must answer `PSLVERR` with zero read data, and `IRQ_ENABLE` and `LOCK` must read their reset values afterwards and still take a write. `o_pready`, `o_pslverr` and `o_prdata` are checked just before every rising edge of every reset cycle |
| `spec_dvfs_code_hold` | Every `o_vreg_code` and `o_pll_code` in every cycle from the first rise of its request after power-up, before which the code is undefined: a code of the VF table when a request rises, and that code in every later cycle until the next request rises, while the request is high or low, through a reset and after it. No request rises in the first 1,000 cycles with the sequencer disabled, and none up to cycle `DVFS_REQ_GAP + 1` after a reset. The domains move through P-states 9, 2, 12 and 0 after the first boot. Every port must have started before a four-cycle reset in traffic, and its code is checked in the later reset cycles, in the request gap and over 600 cycles with the sequencer disabled, and then through P-states 9 and 2 after a second boot |
| `dvfs_reset_code_hold` | Manual targets at P15 with every regulator and PLL acknowledging 350 cycles after its request rises, the timeouts at 2,000 and the gap at 300, written again after every reset. Three resets drop requests in flight: one cycle 86 cycles after the raise of regulator 0 to `vf[15].vcode`, one cycle while the PLLs' boot requests are high, and three cycles during the raise. Every `o_vreg_code` and `o_pll_code` must keep the value of the first reset cycle through the reset and up to the next rise of its request, and the devices, which sample the code while their synchronized request is still high after the reset, must see no change. After each reset no request is high up to cycle `DVFS_REQ_GAP + 1`, every PLL boot request rises in cycle `DVFS_REQ_GAP + 2` with `vf[0].fcode`, and each regulator boot request rises four cycles after the last lock of its PLLs at the port with `vf[0].vcode`. After the last reset every domain reaches P15 with no domain error |

Every test with `post=dv/model/droop_model.py` has each throttle event at
the ports checked by the droop model. Every test runs the handshake checks,
and every test except `table_random` and `table_random_s72`, whose random
tables are not safe for the plant, and `ep_vf_falling`, whose table is not
monotonic as the monitor assumes, runs the DVFS safety monitor.

### Guardband in the long run

`long_run` also runs the voltage-guardband adaptation for the whole run,
with `GB_STEP` 5, a period of 2 epochs, `GB_HIGH` 1, `GB_LOW` 0, `GB_CALM`
1, `GB_SEVERE` 5 and `GB_MAX` 3, and the detector margin at gain 0.25, so a
raised level lifts the detector codes of its rail. One guardband setting
(`GB_HIGH`, `GB_PERIOD`, `GB_CALM`, `GB_SEVERE`, `GB_MIN` or `GB_MAX`) is
rewritten every 20,000 to 60,000 cycles. The sequencer runs on manual
targets spread by up to 3 around a random P-state, committed again at
about 30 percent of the visited window boundaries. Every 100,000 to
250,000 cycles one regulator leaves a move unanswered. The regulator is
repaired after the first timeout, so that the retry is acknowledged, and
every other time only after the second, when its error is cleared 500 to
5,000 cycles later and a recovery follows. `GB_LEVELS` is read in epoch cycle 8 of
every epoch, and the droop model compares every read with its replay of
the unit.

`long_run_check.py` then replays every regulator port of the log with the
following rules, written from the DVFS sequencer section of the interface
specification:

| Request | Rule |
|---|---|
| New move | Code `min(255, vf[q].vcode + L * GB_STEP)`, with `q` the largest manual target of the rail's clusters and `L` the largest level of its clusters, both as loaded in epoch cycle 646 before the start |
| Retry after a first timeout | The code of the move it repeats |
| Recovery after an error clear | The voltage low bound at the level of the failed move, and only after a clear |
| Start in epoch cycle 646 | A regulator that is idle, not held after an acknowledge in that epoch, not in error and that wants a move to an index at or above its own raises its request in cycle 647 |

A lowering of the index waits for the PLLs on the regulator, so its start
cycle is not checked. The post script fails when the levels of any
boundary were not read, when the droop model counted fewer than 1,000
raises and lowers (`+GB_CHANGES`), or when the run had no retry or no
recovery.

With seed 31 at full length, without coverage and with one job on a
shared machine, the simulation took 1,076 s (771 CPU s) and the post
script 629 s (621 CPU s, of which the move replay took under 1 s). The
droop model counted 8,006 raises and 8,468 lowers, and the levels of all
9,765 boundaries were read. The replay checked 7,875 new moves (5,089 at
another level than the move before), 57 retries, 28 recoveries and 6,187
starts in epoch cycle 646. The mean level was 0.810 with 26,058 crossings
(2,669 per 1,000 epochs), 21,310 warning trips and 14,979 droop crossings
raised the level in force, and every window boundary, event-log read and
port latency matched.

The tests `long_run_gb_adaptive` and `long_run_gb_fixed` in
`dv/tests/top/long_run.tests` run the first 10^6 cycles of the same
stimulus (seed 31, 1,000 droops), once with the adaptation and once with
`GB_CTRL` 0 and `GB_MAX` 3 (`+GB_FIXED=1`), in which every level read must
be 3 and no raise or lower may occur. You can run the pair with
`python3 dv/run_tests.py --variant rail --filter '^long_run_gb_'`. The
mean level is taken over the 16 clusters of every `GB_LEVELS` read from
epoch 1 on, and the crossings are those of the droop model. Both tests
run in CI with the rest of the list. Their figures are results, not
targets.

| Run | Mean level | Raises and lowers | Crossings | Crossings per 1,000 epochs |
|---|---|---|---|---|
| `long_run_gb_adaptive` | 0.743 | 1,632 and 1,715 | 2,667 | 2,733 |
| `long_run_gb_fixed` | 3.000 | 0 and 0 | 2,197 | 2,251 |

With the fixed guardband the detector codes sit 3 codes higher on every
rail (gain 0.25 times 15 codes), so about 18 percent fewer droops cross.

## Corner-case tests

Each corner case of the requirements has one directed test, named after the
case where a new test was written. The new tests that are not epoch-loop
tests are listed in `dv/tests/top/corner.tests`.

| Corner case | Test | Checks |
|---|---|---|
| Droop during a voltage ramp | `droop_during_vramp` | Four crossings, each in a cycle in which a regulator is mid-slew under an open request and a PLL request waits for its lock. Every group is at level 2 exactly 6 cycles after the crossing and unchanged at 5, the droop model checks every port, the handshakes finish at their targets with no domain error, and the safety monitor runs throughout |
| Commit on a boundary | `commit_on_boundary` | `LIM_COMMIT` with its access phase one cycle before, on and one cycle after a short-window boundary. `LIM_FAST_MW` and `LIM_SHORT_MW` switch at the boundaries the commit rules give, and `LIM_PENDING` follows them. A commit on the boundary of a pending group clears the group and leaves it clear. `commit_window` covers the on-boundary case of the long window |
| Core gated mid-epoch | `ep_tlm_gating` | Core 9 is gated at epoch cycle 700, outside its slot, and core 20 inside its own slot. The estimator is compared with the model on every epoch, and a valid from a gated core in its own slot must be ignored |
| Regulator acknowledge timing out twice | `dvfs_reg_timeout_twice` | A regulator that never acknowledges times out, retries and times out again, which sets its error flag and the interrupt. After the repair and the clear the domain reaches its targets |
| Floor clamp and recovery | `ep_floor_clamp_recovery` | Floors summing to 120,000 mW with the short limit at 80,000 mW and full activity, so the grant sits at the floor sum with low saturation for at least three epochs and the integrator never winds below it. After the load falls to 10% the first epoch with a positive headroom must lift the grant off the clamp |
| VF write during a domain error | `vf_write_domain_error` | With the sequencer disabled and idle and one regulator in error, every `DVFS_VF` write answers `PSLVERR` and the table is unchanged. After the repair, the clear and a fresh handshake the new table is written with every domain at P0 and the domains are moved again. Every PLL then runs at the new table's frequency for its P-state, and the safety monitor checks the new table in every cycle |
| Rail promotion against sibling ceilings (rail build) | `ep_rail_sibling_ceiling` | The grant is pinned with `CAP_MIN_MW = CAP_MAX_MW` to a budget at which promoting one cluster raises its rail voltage past a sibling's ceiling. No target may put a cluster that was inside its ceiling at the old rail voltage over it at the new one |
| PLL retry while its P-state command waits (rail build) | `spec_pstate_retry_wait` | With `DVFS_PLL_TIMEOUT` 4 and `DVFS_REQ_GAP` 1, every PLL locks in the cycle after its boot request rises, so the 16 boot commands contend. The device of PLL 15, last in the arbiter's order, keeps its acknowledge up for three cycles after its request falls, so Fall times out and the same code is requested and acknowledged again while the first command still waits. Every landing is compared with the arbiter replayed from the acknowledges, in which a second acknowledge of a waiting PLL leaves its command in place, and the cores of PLL 15 must see exactly one update, granted after the retry was seen. The program and the checks are those of the `spec_ep_loop` tests, and the class adds the `PLLTIME` (PLL lock and drop latency) and `PHOLD` (acknowledge held after the next fall of one PLL request) commands |
| Handshake engine corners | `dvfs_engine_corners` | A regulator acknowledge held high from reset through two gaps and two timeouts puts the domain in error with no request raised and no other flag set. A clear of every regulator and PLL error bit then clears that one flag and leaves every other engine as it was, and the domains reach new targets. A regulator that stays acknowledged past the Fall timeout and is repaired in the gap retries with the same code and ends with no error |
| VF entry 0 written back before the boot (rail build) | `dvfs_boot_vf_restore` | The write of `dvfs_boot_vf_rewrite`, which lowers `vf[0].fcode` by 8 below the PLLs locked at boot, followed 50 cycles later by entry 0 written back with the sequencer still disabled. With P-state 3 committed for every domain and the sequencer enabled, every `DVFS_VIDX` and `DVFS_FIDX` entry must read 3 within 3 epochs plus three handshakes of 6T + G cycles (39,980 cycles at the reset timeouts and gap), and no domain error may be set |

## Interrupt and status tests

These tests are listed in `dv/tests/top/status.tests`. Their expected
values come from the interrupt, register and DVFS rules of the
specification, and each cycle is counted from an event that the bench
drives or sees at a port.

| Test | Checks |
|---|---|
| `irq_sources` | `DRP_CROSS`, `CUR_TRIP` and `THERM_OVER`: the status bit is clear in a read set up in the event cycle (the crossing pulse two cycles after the sample, the tripping current sample, the cycle after the first thermal code above the limit) and set from the next one, and `o_irq` rises one cycle after the event. A clear in the event cycle loses to the set and a clear one cycle later wins. `o_irq` falls one cycle after a clearing or disabling write and rises one cycle after an enabling write, and other enables leave it low. An over sample during a current hold, a thermal level held through the next code and clusters held tripped set nothing. A thermal limit write moves the level from the cycle after it completes. `DRP_TRIPPED`, `DRP_GROUP_LEVEL` (levels 4 and 2 in groups 1 and 3, then 4 in every group), `CT_CUR_HOLD`, `CT_THERM_LATEST` and `CT_THERM_OVER` are read in steady holds |
| `dvfs_index_timing` | Every domain moved P0, P3, P6, P1, P0 by manual targets. `DVFS_VIDX[0]` and `DVFS_FIDX[0]` are read with the setup phase two cycles after the acknowledge of regulator 0 or PLL 0 rises at its port (the old index) in one move of each direction and three cycles after it (the new index) in the other |
| `irq_epoch_flags` | `IRQ_STATUS.CAP_SAT_HI`, `CAP_SAT_LO` and `FLOOR_LIMIT`, cleared at epoch cycle 100 and read at 900, with `CAP_STATUS`, `ALLOC_STATUS` and `ALLOC_FLOOR_SUM_MW`, over seven epochs: the first run unsaturated at exactly the fast limit, high saturation from the second, floors of 320,000 mW above every grant, then a thermal slot at gain 0xFFFF binding below `CAP_MIN_MW` |
| `dvfs_ack_unexpected` | With the sequencer disabled, so that no request rises, an acknowledge is raised at the port of regulator 0, of the last regulator, of PLL 0 and of the last PLL while its engine is Idle. With only `ACK_UNEXPECTED` enabled, `o_irq` must be low up to three cycles after the acknowledge rises at the port and high in the fourth (seen two cycles after the port, flagged in the next cycle and set at the end of that one). A clear while the same level stays high must leave the bit clear, and the next level, three cycles long, must set it again at the same distance. Acknowledges of regulator 0 inside the request gap after reset and of PLL 1 from the gap into Low set nothing, and `DVFS_ERR` stays clear |
| `spec_therm_all_clusters` | The bench's thermal model, held still, sends every cluster a different code once every 1,024 cycles. After the reset limits and after a limit is written for every cluster, every `CT_THERM_LATEST` element and `CT_THERM_OVER` are read, and each limit write is followed by a read of `CT_THERM_OVER` in the next cycle. In four rounds every cluster then moves to a new code on the other side of its limit, some codes equal to the limit. Around each sample the code or the over word is read twice, two cycles apart, with the first read set up in the sample cycle or in the cycle before it, so that across the rounds each cluster's load and over edge is read on both sides of the cycle after the sample. Every element is read again after each round, and while a code that would flip each over bit lies on every port with its valid low. Limit writes then set or clear every cluster's over bit. Each read is compared with the last code sent with its valid high before the read's setup phase and the limit in force there |
| `spec_tlm_clear_link` | A missing beat and an out-of-slot valid in each half of the telemetry words, twice. A clear of `IRQ_STATUS` bit 0 and then bit 1 leaves all four words set, and a clear of the words, one word at a time, leaves both `IRQ_STATUS` bits set and `o_irq` high |

## Estimator, averager, capping and reset tests

These tests are listed in `dv/tests/top/spec_first_half.tests`. The
`spec_ep_loop` programs come from `dv/model/spec_ep_program.py` and run on
`test_spec_loop_base`, which adds four commands to the epoch-loop
programs: `COUNT` replaces the cores' event counts at epoch cycle 8,
`CUR` holds a rail's current samples at one value, `THERM` holds the
clusters' temperatures at a thermal code, and `VACKAT` holds the
next acknowledge of a regulator back to a given cycle of the following
epoch. `spec_ep_check.py` runs every check of `ep_check.py` against the
reference model and then the test's own checks, whose values are typed
from the specification.

| Test | Checks |
|---|---|
| `spec_cap_no_limit` | `LIM_ENABLE` 0 for 13 runs while Kp, Ki, the grant clamps and the fast limit change, saturated high and inside the range. `CAP_STATUS` reads binding index 31 and `CAP_HEADROOM` 8388607 in each |
| `spec_cap_tie` | Two or three equal scaled headrooms, each held for two runs: positive and negative rail-current ties, a tie of different differences at different gains, three limits at 0, two limits saturated at 8388607 and two at -8388608, and one enabled limit alone at 8388607. The lowest index binds and `CAP_HEADROOM` is the tied value. The power windows are 0 until the last tie and the rail currents are held by `CUR` |
| `spec_cap_example` | The capping controller's worked example. 64 cores count 1520 of event 0 at weight 1000, so the epoch power is 190,000 mW, a clamp range of one value leaves the integrator at 150,000 x 4096, and the floor sum is 20,000 mW. The example run must give a grant of 155,000 mW and an integrator of 624,640,000 with no flag |
| `spec_est_example` | The estimator's dynamic-power example. Core 0 counts 1000 of event 0, and its regulator's acknowledge from index 2 to 5 is placed so that the change takes effect at epoch cycle 256 of the counted epoch. `EST_DYN_MW` must be 488, and with every leakage entry 1000 at `EST_LEAK_SCALE` 0x400, `EST_LEAK_MW` 1000 |
| `spec_est_leak_example` | The leakage example at voltage code 0x38 (entry 0 of the VF table, with the sequencer disabled) and thermal code 0x0C0 (the bench's cluster temperatures held by `THERM`) with every entry 1000, then the four entries around that point made different, the thermal code moved to 0x0E0 and the voltage code to 0x3C. Each `EST_LEAK_MW` is compared with the specification's formula |
| `spec_est_saturation` | Ten epochs of set counts and gating that put each result at, just below and far above 0xFFFFF: leakage exactly 0x100000, dynamic power 0x100000, 0x100001 and far above, dynamic power exactly 0xFFFFF, a total of 0x100000 from unsaturated parts and one of exactly 0xFFFFF. Each result is compared with the specification's formulas |
| `spec_avg_shift0` | Both window shifts at 0 with windows of one epoch, each shift moved to 15 and back to 0, with the activity moved every epoch. At shift 0 each window average must equal the epoch power of the same epoch |
| `spec_thr_arbiter` | Manual targets that make every PLL lock in one cycle at boot and at a raise, and that lower two or three domains at once, so that their P-state commands contend. Every landing at the core ports (cycle, update mask and the codes of all 64 cores) is compared with the round-robin arbiter of the specification replayed from the PLL acknowledges at the ports: a command request is high from three cycles after the acknowledge is first high at the port and lands three cycles after its grant. The run must hold a command that waits, a grant that passes over a lower-numbered requester, and a command that repeats the held code (the boot commands to P-state 0) |
| `spec_reg_reset_table` | `dv/model/spec_reset_table.py` parses the register tables of the specification into every element's address and reset value, and the test reads them all after reset, the live words first: the start-up gap's `DVFS_STATUS` first, then every RO and W1C word before the first result. `TIMEBASE_LO` must read the cycle of its setup phase |
| `spec_cap_reset_run` | Seven segments, each reset in epoch 3, three times in epoch cycle 310 (a capping run in progress) and three times in epoch cycle 325 (its result cycle), for 1 to 4 cycles. Each segment sets the estimator weights, a fast limit of 52,000 mW and floors summing to 48,000 mW, and is checked against the model by `spec_cap_reset_check.py` as in `ep_alloc_reset`. Back-to-back reads placed by a `READS` line, two cycles apart and in alternating parity, read `CAP_GRANT_MW` with the setup phase in cycles 1344 to 1352 and `RESULT_STATUS` in 1346 to 1352 after each reset. The grant must read 0 up to cycle 1348 and the model's grant from `I = 0` and a floor sum of 0 from cycle 1349, and `RESULT_STATUS` 0x3 up to cycle 1348 and 0x7 from 1350. The test fails when the integrator or the floor sum of the segment before the reset would give the same first grant |
| `spec_reset_first_cycle` | Every output that has a reset value is checked just before the first clock edge at power-up and in the first cycle of three resets made with throttle levels, P-states and `o_irq` raised, one of them in epoch cycle 3 with `o_core_epoch` high |
| `spec_reset_edges` | Every output other than the APB response in every reset cycle and in cycle 0, over the power-up reset and three resets in traffic. In the first reset cycle the outputs must show what operation without the reset gives: a droop crossing placed so that its landing and epoch cycle 3 fall in that cycle (every core at the new level with its update bit high, `o_core_epoch` high), held P-states, `o_irq`, regulator and PLL codes, and a regulator and a PLL request raised three cycles before the reset. In every later reset cycle and in cycle 0 every output other than `o_vreg_code` and `o_pll_code` is 0. Each code must keep the value of the first reset cycle there and after the reset until its request rises again, and keep the code of a rise while the request is high. After power-up a code is checked only from the first rise of its request, and each must have been checked against a held code other than 0 in a later reset cycle or in cycle 0. `o_pready`, `o_pslverr` and `o_prdata` are checked just before every rising edge of every reset cycle, with a read of `ID` in the access phase of each first reset cycle |
| `spec_drp_status_timing` | `DRP_TRIPPED` and `DRP_GROUP_LEVEL` read in pairs set up two cycles apart around a crossing at sample t, the re-arm that follows it and a rail-current trip in cycle s: `DRP_TRIPPED` reads the old state in t + 1 and the new one in t + 2 for a trip and for a re-arm, and `DRP_GROUP_LEVEL` the old level in t + 2 and the new one in t + 3, and for the current trip the old level in s and the new one in s + 1 |

## Early droop warning tests

These tests are listed in `dv/tests/top/warn.tests` and run in both builds
with the droop model as their post script, so every throttle change at the
ports is compared with the model. Each test also checks its own cases at
exact cycles, typed from the Early droop warning section of the interface
specification: a warning trip of sample t at the ports in t + 7, a flag in
`WARN_TRIPPED` from a read set up in t + 3, a count from t + 5, and a flag
dropped by a write from the second cycle after its access phase. Most tests
force the cluster rates (`force_cluster_rate`) and the detector codes, so
the averages start exactly at the rate of sample 0, and use a fast shift of
0 and a slow shift of 4, with which a step of the rise code plus two trips
on its first sample. A pulse of a few samples makes the fall after it
re-arm the flag as soon as its hold count has run out.

| Test | Checks |
|---|---|
| `warn_steady_one_trip` | Rates from the core model. One cluster and then all 16 step from idle to full activity, so the floor at level 2 lowers their rates to 11 per core and its release raises them again. Every group is at level 2 seven cycles after the step, each cluster counts exactly one trip, and after 6,000 cycles every group is back at 0 |
| `warn_droop_ramp_floor` | A droop at level 6 with a warning held under it at level 2 and then 4 (hold 600, dwell 24). The ramp steps one level per dwell down to the floor, holds there with `DRP_GROUP_LEVEL` at the floor, and steps on from the cycle the flag drops |
| `warn_rise_zero_release` | A rise code of 0 written to a holding cluster in both scopes: `WARN_TRIPPED` reads 0 from the second cycle after the access phase, which is the first dwell cycle of the ramp at the ports. A step under rise code 0 trips nothing, and writing the code back while the rise lasts trips at the ports six cycles after the write |
| `warn_reset_enable` | Every cluster trips under full activity, then a reset with the floor up and the rates throttled, and `WARN_CTRL` written with its setup phase in cycle 0. `WARN_AVG` reads 60 per cluster from cycle 3, and no cluster trips or counts for 2,000 cycles, also with every rise code at 1 |
| `warn_window_two_trips` | Trips at samples t and t + 40 and crossings at t + 60, t + 80 and t + 200 with a window of 100 and `WARN_LEVEL` 0: `WARN_COUNT` 2, `WARN_HIT` 1 and `DRP_UNWARNED` 1, each read two cycles apart around its first cycle. A window of 0 leaves a crossing one sample after a trip unwarned |
| `warn_same_sample_cross` | A trip and a crossing of severity 1 in one sample: level 1 at t + 6 and 2 at t + 7, the crossing unwarned and the next one a hit. A warning of sample t and a crossing of sample t + 1 reach the channel in one cycle, which goes straight to the larger level at t + 7, and a droop above the floor ramps down from it |
| `warn_during_release` | With `WARN_BLANK` 20, a rise decided in the last blanked cycle trips one sample late and one decided in the cycle of a decrease trips on time. With blanking off, a warning while the ramp is above the floor leaves the ramp's steps where they were, and a floor of 3 raises a ramp at 2 at sample plus 7 |
| `warn_droop_during_warning` | A warning holds every group at 2, a droop in group scope raises its group to 5 at sample plus 6 and escalates to 7, a crossing of severity 1 in another group changes nothing, and the droop group ramps down to the floor |
| `warn_gate_wake` | A core gated and woken while its cluster holds: the fast average drops by the gated core and returns, the wake is not a trip and the floor leaves after its hold. A core gated until the averages settle trips on its wake sample |
| `warn_settings_writes` | `WARN_SHIFT` written during a step, with every `WARN_AVG` read compared with the averages of the specification's update. `WARN_LEVEL` raised and lowered, `WARN_SCOPE` set and cleared, `WARN_HOLD`, `WARN_BLANK` and `WARN_WINDOW` written while their counts run, `WARN_CTRL.ENABLE` cleared while a flag holds and set during a rise, and a re-arm code raised while the flag waits on it, each at the cycle the specification gives |
| `warn_reset_access` | A reset in mid-warning with reads set up from cycle 0 (flags, group level, averages of sample 0, counters, settings), a write and a read whose access phase is cycle 0 (`PSLVERR`, nothing changed), and an enable set up in cycle 0 with a step on sample 1, which reaches the ports in cycle 8 |
| `warn_counter_saturation` | 1,000 trips each followed by a hitting crossing, then up to 65,534, 65,535 and beyond for `WARN_COUNT` and `WARN_HIT`, and for `DRP_UNWARNED` with a window of 0. A clear in the cycle of a pulse reads 1, a clear one cycle later reads 0 |
| `warn_page_map` | Every word from 0x1000 to 0x13FC read after reset, written with all ones and read again, against the register table of the specification and the header. Every 16th word from 0x1800 to 0x3FFC (0x40 apart), the last word and 64 random words answer `PSLVERR` to reads and writes, and `gb_page_map` covers the guardband page from 0x1400 to 0x17FC. `IRQ_STATUS.WARN_TRIP` reads 0 in t + 4 and 1 in t + 5, `o_irq` follows it and falls after the clear, and another enable leaves it low. `LOCK.CT` leaves the page writable, `LOCK.DRP` refuses every warning setting and not the counters |
| `warn_shift_blank_hold` | `WARN_SHIFT` written while a flag is high, once in its hold and once after the hold has run out: the averages read two and four cycles after the write follow the new shift from the cycle after it, and the re-arm falls on its computed cycle, seen as the start of the ramp at the ports. `WARN_BLANK` written while a flag is high: a droop ramp loads the new count, a second decrease while it runs loads it again, and a rise is blanked up to the last blanked cycle and trips one cycle later |
| `warn_reset_cycles` | `WARN_AVG` read with setup in cycles 0, 1, 2 and 3 after reset: 0, 0, then the averages of sample 0. A one-cycle reset in the pulse cycle of a trip and a crossing leaves every counter, `WARN_TRIPPED` and `IRQ_STATUS.WARN_TRIP` at 0, and a one-cycle reset in a blanking-load cycle leaves a rise of sample 1 at the ports in cycle 8 |
| `warn_irq_set_clear` | A W1C clear of `IRQ_STATUS.WARN_TRIP` with its access phase one cycle before, in and one cycle after the trip's set cycle, with the bit set or clear before it. The set wins in its own cycle, and `o_irq` is checked in every cycle around it |
| `warn_current_floor` | A current trip to level 5 above a warning floor of 2 releases by the dwell down to 2, a current hold keeps its group at 5 past the end of the flag and then ramps to 0, and a current trip at the floor's level changes no port |
| `warn_raise_escalation` | A warning raise and a severity escalation with no new crossing in one cycle, for floor and severity 2 and 5, 4 and 3, and 3 and 3: the larger level at t + 7 with t + 6 unchanged, then the ramps |
| `warn_write_on_load` | `WARN_HOLD`, `WARN_BLANK` and `WARN_WINDOW` each written with the access phase in the cycle their count loads, which loads the old value, and one cycle earlier, which loads the new one |
| `warn_trip_cross_credit` | A trip at t0, then a trip and a crossing in one sample at t0 + 40 (a hit, not unwarned) and a crossing at t0 + 60 (a second hit, because the new trip has its own credit): `WARN_COUNT` 2, `WARN_HIT` 2, `DRP_UNWARNED` 0 |

## Guardband epoch-loop tests

These tests are listed in `dv/tests/top/gb_epoch.tests` and run in both
builds. `dv/model/gb_program.py` writes their programs, the class
`gb_loop` runs them with the DVFS commands of `dvfs_traffic`, and
`dv/model/gb_check.py` checks the log. Every test writes the calibrated
estimator and allocator tables with `GB_EST_SCALE` and `ALLOC_VSQ_GB`
calibrated for the codes that the table and `GB_STEP` request, saturation
at 255 included, and writes `GB_STEP` (5 unless stated) before it enables
the sequencer. With the reset table and a step of 5, no two (index, level)
pairs share a code.

The levels decided at a boundary are read from `GB_LEVELS` in epoch cycle
12, and the domain levels are taken from them (the largest of a rail's
clusters, or a core's own cluster). As in the other epoch-loop tests, the
models of the later units are fed these results of the guardband unit.

The post script checks those levels against a replay of the guardband
unit. It steps the front end of the droop model on the `DRP` lines with the
droop settings written, and the unit of `gb_ref.py` on its crossings,
tripped flags and severities with the guardband settings written, from every
reset release, as the droop model does in the other guardband tests. Every
`GB_LEVELS` read is compared with the unit's levels in its setup cycle, and a
mismatch names each cluster whose level differs. The test fails when the
levels of any boundary from epoch 1 to the last of the run are not read back
before the next boundary. The other reads of the guardband page, the
`GB_STEP` refusals and `IRQ_STATUS.GB_MAX_RAISE` are compared as in the
droop model.

The level targets of the sequencer are the levels of boundary n from epoch
cycle 646 of epoch n. The post script replays every regulator request
through the handshake engine and checks that every new move carries the
level target in force in its start cycle, that the recovery after an error
clear carries the level of the failed move, and that every retry keeps the
code of its move. It resolves each acknowledged code to its (index,
level) pair and checks every estimate bit for bit against the model with
the scaled weight rows of both pairs, and every allocator run with each
voltage domain priced at the larger of its decided level and the level it
had acknowledged in the grant cycle. Where the adaptation is off, every
cluster must read the `GB_MAX` in force in the boundary cycle. The
`GB_VLEVELS` reads are compared with the acknowledged levels of the model
where no level changes within 3 cycles of the setup phase. The sequencer
checks of `dvfs_traffic` run as well, with a normal-mode start that keeps
its index allowed when the level differs. The class logs the detector
codes for the replay.

| Test | Checks |
|---|---|
| `gb_closed_loop` | The activity step of `ep_closed_loop` with the adaptation on (period 2, high 2, calm 1, `GB_MAX` 3) and the detector margin at gain 0.25. Clusters 0 to 3 droop three times an epoch throughout and clusters 4 to 7 in bursts of six epochs, so at least one boundary must hold three different cluster levels. The long window must settle within 2% of the limit inside 40 epochs and the fast window stay at most 5% over. With seed 421 both builds made 168 level changes at 74 enabled boundaries, 36 of which held three different levels |
| `gb_estimator` | Levels moved by `GB_MAX` with the adaptation off at every boundary, some with no P-state change, and fast-limit and activity changes. The estimator is compared on every epoch, and the run must have voltage reports whose level alone changed inside the counted epoch and reports whose index and level changed |
| `gb_dvfs_faults` | Pinned budgets and a new level at every boundary. Regulator 0 answers its move of epoch 5 past the timeout and is repaired during the first attempt, with a request gap of 500, so the retry rises after the next level target is loaded. Its move of epoch 9 is never answered, the retry times out too, and after the repair and the clear of epoch 11 the recovery must carry the level of the failed move. Epochs 13 and 16 repeat both cases, the second on the last regulator. The run must have a retry and a recovery whose level differs from the target in force, counted apart from the new moves |
| `gb_detector_traffic` | 40 epochs of pinned budgets swinging between low and high, activity changes and levels 1 to 3, with the detector margin at gain 0.25 and no droop. No throttle may rise at the core ports, `IRQ_STATUS.DRP_CROSS` and `DRP_EVENT_COUNT` must read 0 at the end, and the margin term must have risen above 0 |
| `gb_level_only` | Fixed manual targets and levels moved between 0 and 3 at eight boundaries. The run must have raises and lowerings of the level at the held index, each started at the cycle the start rules give |
| `gb_fixed` | A fixed guardband (`GB_CTRL` 0, `GB_MAX` 3) under the automatic loop with fast-limit and activity changes. Every level must read 3, and the estimator and allocator are compared on every epoch |
| `gb_step_saturation` | `GB_STEP` 31 with P14 at code 220 and P15 at 250, manual targets at P14 and P15, and levels 1, 2, 3 and 0. Codes saturate at 255, where several P-states share the code and the allocator targets decide the index. The run must request code 255 |

## Voltage-guardband tests

These tests are listed in `dv/tests/top/gb.tests` and
`dv/tests/top/gb_cases.tests` and run in both builds with the droop model
as their post script, so every read of the guardband page,
`IRQ_STATUS.GB_MAX_RAISE` and `o_irq` is compared with `gb_ref.py`,
and every throttle change at the ports with the droop model. Each test also
checks its own cases at the cycles of the Voltage-guardband adaptation
section of the interface specification: a crossing of sample `t` counted in
cycle `t + 2`, a flag visible from the cycle after it is set, the levels,
counts, flags and period counter of a boundary `b` from a read set up in
`b + 1`, and the counters and `GB_MAX_RAISE` from `b + 2`. Crossings are
forced on the detector codes, one every other sample, with the filter off
and no noise. The tests run the unit with `GB_STEP` at 0 and the DVFS sequencer disabled,
except `gb_reset_values`, `gb_step_rule`, `gb_fixed_guardband`,
`gb_step_domain_error` and `gb_level_in_flight`. For every `GB_STEP` write
the droop model replays each regulator and PLL handshake through the engines
of `dvfs_ref.py`, and expects `PSLVERR` from a domain error to the end of the
gap that its clear starts.

| Test | Checks |
|---|---|
| `gb_raise_count` | Three, four and 300 crossings in one epoch with `GB_HIGH` 4: the count saturates at 255, the clusters at 4 and above rise by one and the one at 3 keeps its count. Raises up to `GB_MAX` 3, then a raise requested at it: the level holds, the count clears, `GB_RAISES` does not move, `IRQ_STATUS.GB_MAX_RAISE` reads 1 from `b + 2` and `o_irq` rises in `b + 2` and falls after the clear. `GB_HIGH` 0 raises every cluster below `GB_MAX` |
| `gb_severe` | Severities 4 and 3 against `GB_SEVERE` 4, the flag from the cycle after the trip, a flag set by a tripped cycle after a shallow crossing, the raise of every flagged cluster to `GB_MAX`, `GB_SEVERE` written to 0 still flagging until the next boundary, a severe raise at `GB_MAX` setting `GB_MAX_RAISE`, and severity 7 with the rule off |
| `gb_severe_deepening` | Codes 45, 43, 41, 37, 33 and 30, four samples each, under a trip code of 45 and depths 5 to 15 with `GB_SEVERE` 7: one crossing at severity 1, the flag from the first code 30 sample plus three cycles, `GB_MAX` at the next boundary. The same droop stopping at 33 leaves the flag clear and the level at 0 |
| `gb_calm_lower` | 17 boundaries with a period of 2 and `GB_CALM` 2 from every level at 3: a calm cluster, one with `GB_LOW` crossings a period, one with a busy period and one raised inside a period, each lowered every second calm period down to 0, the lower rule at level 0 holding the level with no pulse, and the calm counts after every boundary |
| `gb_limits` | `GB_MAX` 0 after reset, raises up to `GB_MAX` 2, `GB_MAX` lowered below a level, `GB_MIN` 2 above `GB_MAX` 1, `GB_MAX` raised under `GB_MIN`, a raise between the limits, both limits at 3 and at 0 with no pulse from any limit, and a fixed guardband of `GB_MAX` 2 with the adaptation off |
| `gb_enable_off` | The enable cleared with its access phase in the cycle before a boundary (every level at `GB_MAX`, counts, flags, calm counts and period counter at 0, a crossing in the boundary cycle not counted, no pulse), nothing counted while off, `GB_MAX` still applied, the enable set in a boundary cycle (used from the next one, which loads the period and ends none), and the enable cleared in a boundary cycle |
| `gb_reset_values` | Every setting and output at its reset value, four epochs of severity 7 crossings on every cluster that change no level, count or flag, DVFS moves that request only VF-table codes, and `GB_VLEVELS` at 0 |
| `gb_settings_boundary` | Every unit setting written with its access phase in the cycle before a boundary, where it is used, and in a boundary cycle, where the old value is used and the new one from the next boundary: `GB_CTRL`, `GB_HIGH`, `GB_MAX`, `GB_PERIOD` at two period ends, `GB_MIN`, `GB_LOW` and `GB_CALM` at period ends, and `GB_SEVERE` for the trips after the boundary |
| `gb_boundary_events` | A crossing counted in the boundary cycle (toward the next decision, also after a raise and after a period end) and in the cycle before (in this decision), a raise at a period end that starts the next period clean against one inside a period that is not calm, and a severe trip in the boundary cycle of a boundary that decides nothing for its cluster and of a period end, each raising its cluster to `GB_MAX` at the next boundary |
| `gb_period_edges` | Period 1, where every boundary after the first ends a period, so a raise and a lowering alternate, and period 0, which loads 256 at a period end, counts down over 256 boundaries and lowers at its end |
| `gb_step_rule` | `GB_STEP` refused in the start-up gap, taken with the sequencer disabled and idle, refused unprivileged, refused with the sequencer enabled, refused while the boot handshakes run after it is disabled (PLL lock of 400 cycles), taken once every port has been low for 300 cycles, and refused under `LOCK.DVFS` with the settings while the counters and `GB_EST_SCALE` stay writable |
| `gb_reset_access` | A reset in mid-period with reads set up from cycle 0 (levels, count, period counter, counter, settings), crossings after it not counted before the first enabled boundary, a write and a read with their access phase in cycle 0 (`PSLVERR`, nothing changed), and one-cycle resets in the boundary cycle and in the pulse cycle of a raise at `GB_MAX`, which lose the decision, the counter and `GB_MAX_RAISE` |
| `gb_counter_clear` | 40 boundaries of period 1 in which every cluster rises and falls in turn, with `GB_RAISES` and `GB_LOWERS` cleared in the boundary cycle and in the pulse cycle (both read 1) and one cycle after it (0), and the final counts of all 32 counters |
| `gb_fixed_guardband` | `GB_STEP` 4 and `GB_MAX` 2 with the adaptation off, then manual targets at P-state 3 with the sequencer enabled: every cluster at level 2 from boundary 1, the last code each regulator acknowledges at the port equal to the table code of P-state 3 plus 8, and every domain at level 2 in `GB_VLEVELS` |
| `gb_random` | Three segments of 20 epochs, the second and third after a reset placed in a boundary cycle, in the cycle after it or mid-epoch. Every epoch writes up to three random settings and one more with its access phase in the cycle before the boundary or in it, and drives up to six clusters with one to five crossings of random severity. `GB_LEVELS` is read in the first or second cycle after every boundary and a random view of the unit just after it, and counters, `IRQ_STATUS.GB_MAX_RAISE` and `IRQ_STATUS` reads come now and then, all compared by the droop model with `o_irq`. The test fails when fewer than 10 level reads differ from the read before or fewer than 20 show a level above 0. With seed 415 the rail build made 249 level changes, 79 raise, 54 lower and 16 max pulses |
| `gb_page_map` | Every word from 0x1400 to 0x17FC read after reset, written with all ones and read again against the page of the specification and the header: settings read back their bits, counters clear, read-only words and every unmapped word answer `PSLVERR` (`GB_VLEVELS` words 1 to 3 unmapped in the rail build), and the table parts read their active copy until a commit and the boundary after it. Unprivileged writes, `IRQ_ENABLE.GB_MAX_RAISE`, `LOCK.EST` and `LOCK.ALLOC` |
| `gb_counter_strobe` | Twelve boundaries of period 1 in which every cluster rises and falls in turn. `GB_RAISES` and `GB_LOWERS` are written with `PSTRB` 0 and data all ones or 0, with one strobe on a zero lane, with data 1 and no strobe, and with strobes on the upper lanes only, each away from a pulse (reads 0), in the pulse cycle (reads 1), in the boundary cycle (reads 1) and one cycle after the pulse (reads 0). An unprivileged write with `PSTRB` 0 answers `PSLVERR` and keeps the count. The final counts of all 32 counters are read. A clear that follows the strobes or the data, as a byte-lane or W1C write would, leaves a count |
| `gb_step_domain_error` | The last regulator never acknowledges its boot request and fails at its second timeout (timeouts 600 and 64). With the sequencer disabled and every port low for 300 cycles, the error words show that one flag and `DVFS_STATUS` reads idle, and a `GB_STEP` write answers `PSLVERR`. A write in the gap after the clear is refused as well, and one 400 cycles later is taken. PLL 0 then fails its move to P2 in the same way, and the same three writes follow. A block that refuses `GB_STEP` only while enabled or busy takes the write in error |
| `gb_level_in_flight` | `GB_STEP` 4, every domain at P3, and `GB_MAX` 1 and then 2 with the adaptation off. Regulator 0 acknowledges its level 1 move of epoch 3 1,100 cycles late, so level 2 loads in epoch 4 while that request is high. Every other regulator requests the P3 code plus 4 in epoch cycle 647 of epoch 3 and plus 8 in epoch cycle 647 of epoch 4. Regulator 0 keeps the code plus 4 up to its acknowledge, reads level 1 in `GB_VLEVELS` while the others read 2, raises nothing more in epoch 4, and requests the code plus 8 in epoch cycle 1 of epoch 5 |

## One-cycle reset tests

These tests are listed in `dv/tests/top/reset_writes.tests` and run in both
builds with the droop model as their post script. Each places a reset of
exactly one cycle right after a write that the specification takes only in
some state of the block (a `GB_STEP` or `DVFS_VF` write with the sequencer
disabled, idle and free of errors, a lock bit, a commit or a shadow write),
mostly with the sequencer enabled afterwards. After every reset the test
reads the written registers with the first setup phase in cycle 0 and checks
the outputs in cycle 0 (requests, throttle levels and updates, P-states and
their updates, the epoch strobe and `o_irq` all 0). It then checks the DVFS
settings, the whole VF table, the error words, `LOCK`, `LIM_PENDING`, the
guardband levels and the first, middle and last `DVFS_VIDX` and
`DVFS_FIDX` against their reset values. The boot after the next enable is
checked at the ports: every PLL requests `vf[0].fcode` in the same cycle,
two cycles after the access phase of the enable, or in cycle `G + 2` when the enable
is written in the start-up gap, and each regulator requests `vf[0].vcode`
four cycles after the last lock of its PLLs. Every regulator model starts at
the P0 voltage, so a boot move takes only its latency.

| Test | Checks |
|---|---|
| `reset_gb_step_idle` | `GB_STEP` 5 written with its access phase in cycle 310, reset in cycle 332 with the sequencer disabled and idle. `GB_STEP` reads 0 from cycle 0 and a write in the start-up gap is refused. With `GB_MAX` 1, manual target P0 and the sequencer enabled in cycle 290, every regulator requests its level 1 move in epoch cycle 647 of epoch 1 with code `vf[0].vcode` (a step of 0), and `GB_VLEVELS` reads level 1 |
| `reset_gb_step_enabled` | The same write followed by `GB_MAX` 1, manual target P0 and the enable. Every regulator requests its level 1 move with code `vf[0].vcode` plus 5, and the reset falls ten cycles into that request, which is high in the reset cycle. After it, the checks of `reset_gb_step_idle` |
| `reset_vf_pll_req`, `reset_vf_pll_lock`, `reset_vf_vreg_req`, `reset_vf_idle` | `DVFS_VF(15)` 0xC8F0 written in cycle 310, then both timeouts 400, `DVFS_REQ_GAP` 300 and the enable. The reset falls ten cycles into the PLL boot requests (all high in the reset cycle), three cycles after PLL 0 locks at the port, ten cycles into the last regulator boot request (all high in the reset cycle, regulator acknowledge after 40 cycles), or with the boot done and `DVFS_STATUS` reading idle. `DVFS_VF(15)` reads 0xC8F4 from cycle 0 and a write of it in cycle 12 is refused. A last segment enables the sequencer in the start-up gap and checks the boot from cycle `G + 2` |
| `reset_vf_loop` | The four placements of the `reset_vf_*` tests in one run, idle twice |
| `reset_lock_boot`, `reset_lock_applied` | A setting of every lock group written away from its reset value (`DVFS_VF(15)` and `GB_STEP` among them, while the sequencer is idle), the epoch group committed and the sequencer enabled, then `LOCK` 0x7F and the reset in the cycle after its access phase, while the PLL boot requests are high or after the epoch group has applied. `LOCK` reads 0 from cycle 0, a locked setting takes a write from cycle 12, every written setting reads its reset value, and after the start-up gap every one of them and `LIM_COMMIT` take a write |
| `reset_lock_settings` | `reset_lock_applied` without the `DVFS_VF` and `GB_STEP` writes (`+NO_TABLE`), so only the locks and the other settings meet the reset |
| `reset_commit_pending`, `reset_commit_refused`, `reset_commit_taken` | Settings of the epoch, short and long groups committed and applied at their boundaries, with the sequencer enabled, then a second set written and committed. The reset falls in the cycle after that `LIM_COMMIT`, after a refused `LIM_SHORT_MW` write while all three groups are pending, or after a taken `LIM_FAST_MW` write once the epoch group has applied and the short and long groups are still pending. `LIM_PENDING`, the next window boundaries and every setting read their reset values from cycle 0, and a commit with no write leaves them there after the long boundary, so the shadow copies were reset too |

## Droop model

`dv/model/droop_model.py` replays a `bench.log` through a cycle model of the
droop front end, the sequencer, the current limiter and the throttle tree,
written from the interface specification, and compares every `THR` line
with its prediction. It also keeps the droop event log: every crossing that
leaves the front end is written with its timestamp, cluster and code, and
every `EVR` read of the log, its timestamp, drop count, entry count and
`IRQ_STATUS.EVT_OVERFLOW` is compared with the model. Where `IRQ` lines are
logged and no interrupt but the overflow is enabled, `o_irq` is compared in
every cycle. It runs the early warning unit on the `IR` and `PG` lines, so
the ports are predicted with the warning floor, and it checks the reads and
refusals of the warning page, `DRP_GROUP_LEVEL` and
`IRQ_STATUS.WARN_TRIP`, and the port latency of every warning and droop
that raises a group (see Epoch-loop reference model, Droop model and early
warning). It runs the guardband unit on the front end's crossings and
trips and checks every read of the guardband page and
`IRQ_STATUS.GB_MAX_RAISE` (see Epoch-loop reference model, Voltage
guardband). Use it as a post script.

To replay long runs quickly, the model skips cycles in which nothing can
change. In the other cycles it reuses the front end's outputs while the codes
and settings stay those of a cycle that changed no front-end state, takes the
crossings and severities of each group's scope once per sample, and keeps
warning averages that the last cycle left unchanged while the rates and
shifts stay the same. On the bench log of `long_run` (rail, seed 31, 10^7
cycles, without coverage) it took 300 CPU s, against 826 CPU s before these
shortcuts in a run beside it on a shared machine, and printed the same lines.
The bench took 614 CPU s for that run, about 57 percent of it in the clocked
blocks of the design and the bench top and a quarter in the bench's classes.

`make formal` also proves the droop path from the detector codes to the core
ports against a model written from the same sections of the specification,
for every input sequence under the register rule
(see Droop latency proof).

## Unit benches

A unit bench lives in `dv/unit/<unit>/` with top module `tb_<unit>` in
`tb_<unit>.sv`, an optional `files.f` (RTL paths from the repository root)
or `files_<variant>.f` (used instead for that build, and may begin with
`+define+LAT_VARIANT_IVR`), and `tests.txt` with one test a line:
`<name> [variant=rail|ivr] [seed=<n>] [timeout=<s>] <plusargs...>`. A line
with `variant=` runs only in that build. The runner compiles the packages
first, with the ivr define in the ivr build, and adds `-y rtl`. Each test
runs with `+SEED=<n>` and `+CASE_DIR=<dir>`.

A file list may name another list with `-f <path>`, the path from the
repository root, and every reader reads that list in its place. `-F` is
refused.

Every unit bench includes `dv/unit/lat_unit_tb.svh` for its clock, its cycle
watchdog (`+MAX_CYCLES=<n>` overrides the bench's limit), the verdict line and
the zeroing of the coverage counts at the first edge out of reset. The same
file holds the keyed stimulus stream (`lat_unit_pkg::keyed_stream`). A bench
starts a stream for every run from the test's seed, a name and the run index,
so a change to one test or run leaves the stimulus of the others alone, and a
seed gives the same stimulus in every simulator.

The `alloc` bench keys each run's stream by the mode and the run index, and
draws the power-up tables from index -1. The guardband levels and the
`vsq` rows of levels 1 to 3 come from a second stream with the same keys,
so the draws of the modes without levels are those they had before. The
`+LEVELS` argument chooses the levels (`zero`, `random` or `top`) and
`+VSQ` the rows (`up`, a guardband step per level with the terms
saturated at 0xFFFF, or `cheap`, each level below the one beneath it). The bench drives the run's levels in the grant cycle
and new random levels in the cycle after it, so a level read in any other
cycle gives wrong targets. Besides the outputs, it compares the total of
the check pricing, read at the publish stage's port in the last check
cycle, with the model's price of the targets, because only an assertion
reads that total in the design and the assertion passes a total that is
too low. A level mode fails when it never meets the cases it exists for:
an acknowledged level above, below and equal to the decided one, runs with
mixed levels, and in mode `random` a P-state that a level moved (`top`
needs every domain at level 3, `cheap` a P-state that a level raised). Its `reset_phases` test cuts a run by
reset in every cycle from the grant to the cycle after `o_valid`. In the rail
build it also resets every cycle from 130 to 229 after the grant, and once
after `o_valid`, in a run that lowers in all 15 rounds and promotes nothing.
It then resets every cycle from 130 to 264 after the grant (two cycles either
side of the lowering, the walks, the promotion and the pricing), and once after
`o_valid`, in a run that lowers in all 15 rounds and then promotes, and the run
after each of these resets lowers and promotes as well. After each reset the
cut run must not publish, and the next run, granted in the first cycle after
the reset, must give the model's targets from the reset pointer. The test
fails when a run planned to lower and promote falls short of 15 rounds or
promotes nothing.

The `tlm_tree` bench drives `lat_tlm_tree` from its own timebase model,
which restarts at epoch cycle 0 after every reset, and puts new random data
on every core in every cycle, so a beat taken from the wrong core or cycle
shows in its data. In every cycle it compares `o_beat`, `o_missing` and
`o_oos` with the slot rules of the specification, and each of the six
register levels of the tree with the table of registers that hold a slot's
beat (interface specification, Telemetry collection tree, Routing), every
other node of a level holding zeros. No port shows those registers, so the
bench reads `s1a_r`, `s1b_r`, `s2a_r`, `s2b_r`, `root_a_r` and `root_b_r` by
hierarchical name.
At every epoch start it checks that each slot reached in the epoch left the
root exactly once, in slot order, with the absent flag and data formed in its
slot cycle, unless reset was low in one of the six cycles from its slot
cycle. The tree has the same parameters in both builds, and the tests run in
both.

Each test first writes its plan of runs and resets, drawn from a stream
keyed by the seed and the test, and then runs it one cycle at a time. Every
epoch draws its gating, valids and data from a stream keyed by the seed, the
test and the epoch index, and the power-up values and the first reset draw
from index -1. Editing one test therefore leaves the stimulus of the others
alone, and a change to one test's plan moves only the epochs after the
change. The bench calls its step task from one place only, the loop that runs
the plan, because Verilator inlines the task, with its loops over the 64
cores unrolled, at every call site. With 17 call sites the bench compiled to
30 MB of C++.

| Test | Stimulus |
|---|---|
| `slots` | 40 epochs without reset, with gating and valids drawn per core and epoch (awake, gated or toggling, valid in 0 to 100 percent of the own slots and up to 3 percent of the other cycles). Every epoch must deliver all 256 slots |
| `gating` | All 256 gating and valid patterns of a core's four beats, every core valid in every cycle, valids only outside the own slots, every core gated, and gating that rises or falls in each cycle from one before a core's first slot to two after its last |
| `boundary` | A one-cycle reset in each cycle from two before to eight after the slot cycle of every slot, so that the next epoch starts in every cycle around the slot's arrival at the root, then a two-cycle reset at every fifth slot (3,388 resets). Every 32nd reset is followed by a complete epoch |
| `reset` | 400 rounds, 70 percent of them with a reset of 1 to 13 cycles between epoch cycles 4 and 300, a quarter of those followed by a second reset 1 to 8 cycles after the release |
| `random` | 3,000 epochs (about 3.1 million cycles) with a reset of 1 to 12 cycles in about 1 percent of them |

The tests of the other unit benches are these.

| Test | Stimulus |
|---|---|
| `alloc:random`, `random_seed2` | 12 runs of random weights, floors, ceilings, gating, price entries and budgets, every fourth at the full budget |
| `alloc:equal` | Equal weights and one budget, so only the rotating pointer moves the promoted set |
| `alloc:floors`, `gated`, `manual`, `limits` | Budgets below the floor sum (with a saturated floor sum), random and complete gating, manual targets with a gated domain, weight 0, ceilings below floors and the floor limit |
| `alloc:reset` | A run cut by reset at a later cycle in each trial, and a clean run after it |
| `alloc:edge`, `final_bit`, `ties` (rail) | Ceilings, remainders and the final level bit placed exactly on their limits |
| `alloc:rotation`, `rail_raise` (rail) | Promotion walks with candidates around every row boundary and pointer, over every pointer position (`rotation` in both builds) |
| `alloc:mixed_rail`, `rail_ceiling` (rail) | One cluster per rail at P12 and three at P4, and promotions that raise a rail against its siblings' ceilings |
| `alloc:rail_lowering` (rail) | 15 runs that lower in 1 to 15 rounds and then promote a prefix of the candidates, each failing the test unless it lowers in exactly its planned rounds and promotes |
| `alloc:reset_phases` | A reset in every cycle of a run, described above |
| `alloc:levels`, `levels_top`, `levels_cheap` | Random runs with guardband levels: decided and acknowledged levels drawn apart for every voltage domain (`levels`), one of the two at level 3 everywhere (`levels_top`), and level rows below the row beneath them, so a higher level is cheaper (`levels_cheap`) |
| `alloc:levels_edge`, `levels_siblings` (rail), `levels_equal` | The `edge`, `siblings` and `equal` setups with random levels, so ceilings, remainders and promotions fall on level prices |
| `cap_ctrl:random`, `random_seed2`, `reset` | 400 runs of random settings and measurements with ties, `reset` with a reset halfway |
| `cap_ctrl:floor_then_drop`, `windup_ki0`, `windup_ki1`, `none_enabled` | The fast limit exceeded at the floors then a load drop, a large headroom held with Ki 0 and 1, and no limit enabled |
| `droop:latency`, `filter`, `rearm`, `ramp`, `current` | Directed crossings in both scopes, a trip code written in the crossing cycle, the two-of-three filter and its history after reset, re-arm at or below the trip code and at 63, the release ramp with trips and dwell rewrites, current trips and releases |
| `droop:warn` | The warning floor driven on the sequencer's flag inputs: a raise one cycle after the flag, the hold at the floor, the release when the flags drop, a ramp from 6 down to the floor at one step per dwell while flags toggle above the floor, a droop during a warning, group and all scope, level 0, and `WARN_LEVEL` and `WARN_SCOPE` written while a flag is high |
| `droop:random_1`, `random_2`, `all` | 30,000 cycles of random droops, warning flags, settings writes (the warning scope and level included), current and thermal samples and resets against the bench model, and `all` runs every directed test then 10,000 random cycles |
| `droop_warn:example`, `same_sample`, `window` | The statistics example of the specification (trips at samples 0 and 40, a crossing at 60, window 100), a trip and a crossing in one sample with and without an earlier trip, window 0, crossings 10 and 11 samples after a trip with window 10, and a crossing with no trip |
| `droop_warn:blanking`, `hold`, `reset_full` | A decrease in the decision cycle, the last blanked cycle and the trip after it, a decrease while the count runs, blank 0, hold 0 and 10, release by rise code 0 and by enable off during a hold of 4095, and three resets under full-rate traffic with warnings on from cycle 0 |
| `droop_warn:random_1`, `random_2`, `all` | 300,000 cycles of random issue rates, gating, settings writes, level steps, crossings and resets against the bench model, and `all` runs every directed test then 40,000 random cycles |
| `guardband:raise`, `severe`, `lower` | Counts at `GB_HIGH` stepping a level from 0 to 3 and a raise at `GB_MAX`, a trip that deepens past `GB_SEVERE` after a shallow one, a severity one below and equal to `GB_SEVERE`, `GB_SEVERE` 0, calm periods at `GB_LOW`, a busy period and a raise inside the period clearing the calm count, `GB_MIN` holding the level and `GB_CALM` 0 |
| `guardband:limits`, `boundary_flags`, `period_raise` | `GB_MIN` raising every level, `GB_MIN` above `GB_MAX`, enable cleared at a boundary with a crossing and a severe trip in that cycle, a crossing and a severe trip in the boundary cycle counted toward the next decision, a raise at a period end and inside a period, and periods of 1 and 256 (written 0) |
| `guardband:setting_writes`, `saturate`, `reset` | Every setting written in the boundary cycle and in the cycle before it, 300 crossings in one epoch, and a reset in mid-period and in a boundary cycle |
| `guardband:random_1`, `random_2`, `all` | 400,000 cycles of random settings, crossings, trips, epoch lengths of 1 to 24 cycles and resets against the bench model, and `all` runs every directed test then 50,000 random cycles |
| `dvfs:rail_random`, `rail_random_s41`, `ivr_random` | 40 or 30 epochs of random targets with faults, heals and clears, disabled stretches, spurious acknowledges and a reset with acknowledges held through it |
| `dvfs:rail_random_boot2`, `ivr_random_boot2` | Boot P-state 2 with the devices anywhere at or above it and no reset during the run |
| `dvfs:rail_faults`, `ivr_faults` | Directed faults on regulator 0 and its first PLL: two timeouts, acknowledges after withdrawals, stuck high, a PLL lock timeout, a spurious acknowledge, one voltage change per epoch and a reset mid-handshake |
| `dvfs:rail_levels`, `ivr_levels` | Directed level cases on regulator 0 with `GB_STEP` 5 or 7: a level-only raise and lowering started in epoch cycle 646, a level and P-state change in one move, a level change during a move, in a retry and in error with the recovery after the clear, a raise and a lowering saturated at 255 with `GB_STEP` 31, and level-only moves with `GB_STEP` 0 |
| `dvfs:rail_random_levels`, `ivr_random_levels` | The random run with a level target per regulator loaded with the targets, `GB_STEP` 25 or 31, half of the faults on regulators, and a level target apart from the failed move's level for every regulator in error |
| `dvfs:rail_level_reset_error`, `ivr_level_reset_error` | Regulator 0 holds its acknowledge high from reset, so it fails in Low with no move started. A level target of 2 is loaded while it is in error with `GB_STEP` 5 or 7, and after the clear the recovery must request the low bound at level 0 (`vf[0].vcode`), be acknowledged at level 0 and then move to the loaded target and level |
| `dvfs_fdom:command_and_retry`, `boot_low`, `boot_fits` | A P-state command with its retry, and boot P-state 8 with the ceiling at the P0 and at the P8 frequency |
| `estimator:random`, `random_seed2`, `vchange`, `max`, `reset` | Random tables, counts and voltage reports, a voltage change in every domain, every input at its maximum, and a reset in epoch 2 |
| `estimator:gb_random`, `gb_random_seed2`, `gb_change`, `gb_max`, `gb_level0` | Random guardband levels and scale tables with duplicate beats at the window edges, a change of level inside the epoch in every domain (half of them at the same index), scales and weights at 4095 at level 3 with a full-count beat in every cycle of the epoch outside the slots (a sum above `2^39`), and level-0 pairs under scale tables that never hold 1.0. The other modes keep every level at 0 under random scale tables. Every epoch's `dyn_acc` is also compared by hierarchical name in epoch cycle 290, and in the guardband modes `dyn_scale` is drawn from the expected sum so that the result stays below saturation |
| `promote:random_n16`, `random_n64` | 3,000 random walks at the rail (N 16, 4 lanes) and ivr (N 64, 16 lanes) size |
| `promote:pointers_n16`, `pointers_n64` | 48 walks at every pointer, with stops in the first and the last beat |
| `promote:random_n16_l2`, `random_n16_l8` | The walks of `random_n16` on 2 and 8 lanes, where a walk row is not a rail of four clusters |
| `promote:pointers_n16_l2`, `pointers_n16_l8` | 48 walks at every pointer at N 16 on 2 and 8 lanes, with stops in the first and the last beat of that lane count |
| `regs:reset` to `regs:telemetry`, `alloc_target`, `alloc_floor`, `read_hold`, `lock_pending`, `alloc_target_late`, `alloc_floor_late`, `alloc_floor_cfg`, `alloc_floor_cfg_late` | Reset values, `BUILD_ID`, byte strobes, every refused transfer, the commit rules, interrupts and clears, random writes against the map, the lock groups, the event log, `ALLOC_MANUAL` and the telemetry bitmaps, the allocator's targets, floor sum and floor-limit flag with the grant at epoch cycle 325 and 362, the held read of every estimator and allocator table entry, refused `LIM` writes against a commit pending under `LOCK.LIM`, and floor sums summed from the `ALLOC_FLOOR_MW` settings, described below |
| `regs:warn_access`, `warn_lock`, `warn_status`, `warn_counters`, `warn_pages` | The early droop warning page: reset values, implemented bits, byte strobes and refused writes of the settings, `LOCK.DRP`, the live `WARN_TRIPPED` and `WARN_AVG` reads, the statistics counters and `IRQ_STATUS.WARN_TRIP`, and the refused and aliased addresses of the other pages, described below |
| `regs:gb_access`, `gb_step`, `gb_tables`, `gb_lock`, `gb_counters`, `gb_reset` | The voltage guardband page: reset values, implemented bits, byte strobes and refused writes of the settings, the live status views, `GB_STEP` under the VF table's write rule, the shadow and commit of `GB_EST_SCALE` and `ALLOC_VSQ_GB`, their lock groups, the unlisted words of the page, the raise and lower counters, `IRQ_STATUS.GB_MAX_RAISE` and a reset in mid-traffic, described below |
| `thr_tree:modes_*`, `random_*`, `fair_*`, `reset_*` | Every addressing mode for NREQ 16 and 64, 20,000 random cycles, all requesters requesting, and random resets |
| `timebase:carry`, `carry_long_windows` | The carry into the upper half with window lengths up to 6 and up to 40 epochs |

The `droop_warn` bench drives `lat_droop_warn` alone, with the settings,
the sequencer levels and the crossings as free inputs. Its model follows the
Early droop warning section of the interface specification and writes each
average in its plain form (`A - (A >> s) + (r << (8 - s))`), not in the
carry-save form of the design. In every cycle from the first reset edge it
compares each register stage with the model, reading the stages that no port
shows by hierarchical name: `rate_r` and `rate_valid_r` (W1), `hold_r`,
`blank_r`, `level_prev_r` and `trip_r` (W3), and `cross_r`, `window_r` and
`credit_r` (statistics stage). The averages, flags and pulses are compared at
the ports. The random test draws from a stream keyed by the seed and the reset
count, and it fails unless the model met trips, hits, unwarned crossings,
re-arms, blanked rises, releases by rise code 0 and by enable off, a trip and
a crossing in one sample, a credit taken by a later trip, a full average, a
shift change while running and more than one reset.

The `guardband` bench drives `lat_guardband` alone, with boundaries from a
phase count of its own that restarts at reset like the timebase. Epochs are 8
cycles in the directed tests and 1 to 24 in the random ones, because the unit
reads only the boundary strobe. Its model follows the section
Voltage-guardband adaptation of the interface specification, and in every
cycle from the first reset edge it compares every output with the model, the
domain levels taken as the highest level over the cores of each domain. Each
directed test also checks the levels it was written for, and every test
prints its count of checks. The random test fails unless the model met count
and severe raises, raises at `GB_MAX`, lowerings, cleared calm counts, a raise
at a period end, enable cleared at a boundary, levels clamped up and down,
`GB_MIN` above `GB_MAX`, a saturated count, flags in a boundary cycle, flags
dropped by a disabling boundary and more than one reset.

The `timebase` bench checks `lat_timebase` against the window rules of the
specification in every cycle, with window lengths drawn at random after each
boundary. To reach the carry into the upper half it forces the counter and
both window states forward by a multiple of 16 epochs, with the design's own
assertions off for the few cycles around the move, because the forced flops
hold the timebase still for two cycles.

The `promote` bench keys each walk's stream by the test, the walk size and
the walk index, and in its `pointers` tests by the pointer as well, so the
count of walks per pointer can change without moving the walks of another
pointer. `+N` and `+LANES` pick one of four walks built into the bench (N 16
on 4, 2 or 8 lanes and N 64 on 16 lanes, with 4 and 16 lanes the default).
The lane count is not part of the key, so a `random` test on 2 or 8 lanes
draws the same walks as at 4 lanes with the same seed. The bench fails a walk
whose latency differs from the first walk's or exceeds the limit of its
shape. The limits are 7 and 8 cycles at the rail and ivr sizes, as the
specification gives them, and at 2 and 8 lanes the `N / LANES + 1` beats
plus the pipeline depth of the 4-lane and the 16-lane walk (11 and 6 cycles).

The `regs` bench drives the allocator's outputs on the allocator's schedule.
It grants at epoch cycle 325, as the capping controller does in the full
design, or at the cycle given by `+GRANT_CYCLE` (325 to 362, the latest run
start that the allocator's assertions accept), and 320 cycles later publishes in a one-cycle
`o_valid` pulse the targets, floor sum and floor-limit flag that the test
queued for that grant, or else the last result again, as a run on unchanged
inputs would. The `_late` tests are the same tests with the grant at 362. A reset
abandons the run in progress and the queued result and returns every target to
P0, the floor sum to 0 and the flag low. The `alloc_target` test reads every
`ALLOC_TARGET` entry of the build, `ALLOC_FLOOR_SUM_MW` and `ALLOC_STATUS`
after corner, walking and random targets, each published with a random floor
sum and flag. A read whose setup phase is the `o_valid` cycle must return the
new target, and a read whose setup phase is the cycle before must return the
old one, although the target changes during its access phase. The
`alloc_floor` test reads the floor sum and flag in the same way and checks the
`FLOOR_LIMIT` interrupt, which only an `o_valid` pulse with the flag high may
set. A clear must hold while the flag stays high between pulses, the next run
must set the bit again, a clear whose access phase is the `o_valid` cycle must
lose to the set, and `o_irq` must follow the status and enable in the next
cycle. The `read_hold` test writes every estimator and allocator table entry,
reads it back and checks the read that the table block holds for the access
phase (the active and shadow copies), then resets and checks that the held
read is zero, and stays zero after a read that misses the tables. It reads
the held read at the ports of `lat_regs_tables` by hierarchical name. No port
of the block shows it, because a write uses the held shadow read only in the
access phase after a setup phase, and that setup phase reloads it.

The `warn_` tests drive the warning unit's flags, averages and statistics
pulses at the block's ports. `warn_status` changes the flags and averages in
the access phase of a read, which must still return the values of its setup
phase. `warn_counters` counts random pulses into all 48 counters, saturates
them at 0xFFFF and clears them with any data and any byte strobes, and
`warn_lock` clears them with every lock bit set. A pulse in the access phase of a clear must leave the counter
at 1, and one in its setup phase must leave it at 0. Only a trip pulse may set
`WARN_TRIP`, and `o_irq` must rise in the cycle after it. `warn_pages` fills
the event log, sets sticky bits and a negative integrator, then reads and
writes every word from 0x1000 to 0x3FFC. Only the listed words of the warning
page may be served, and no main-map register with the same low 12 bits may
change, pop the log, load a holding register, strobe a clear or, after a
commit, show a written shadow. It also checks that the table block's held read
is neither loaded by a warning-page setup nor joined into its read or write
merge. The page sweep covers the guardband page as well, which must serve
exactly its listed words and, after the commit, show the written table parts.

The `gb_` tests drive the guardband unit's outputs and pulses at the block's
ports and keep their own copy of every setting, table entry and counter,
written from the register map. `gb_access` reads every status word against
the unit's outputs packed by the map, with all ones and three random sets,
and checks that a change in the access phase is not seen. `gb_step` refuses
`GB_STEP` while `DVFS_CTRL.ENABLE` is 1, while busy and with a regulator or a
PLL error flag, each with a `DVFS_VF` write beside it, and changes busy and an
error flag between the setup and the access phase. `gb_tables` writes every
entry of both table parts, checks that nothing loads at two boundaries
without a commit, and commits them with an estimator weight and an
`ALLOC_VSQ` row, which must reach the ports together in the cycle after the
boundary, with a read in the boundary cycle still returning the old copy. It
also commits in a boundary cycle and checks that no page's held table read
reaches a read or a strobe merge of another page. `gb_counters` works like
`warn_counters` on the 32 counters and checks that only `o_max_evt` sets
`GB_MAX_RAISE`. `gb_reset` accesses the page in cycle 0, refuses an access
phase in cycle 0 whose setup phase fell in reset, and resets in the access
phase of a write with a commit pending, the interrupt raised and pulses held
through the reset.

The `alloc_floor_cfg` test sums the floor of every domain from
`o_alloc_cfg` at the grant, with every domain present, and compares
`ALLOC_FLOOR_SUM_MW` and `ALLOC_STATUS` with the sum of the floors that it
wrote, against a budget just below or at that sum. In every round the run
before the commit must still sum the committed floors, and after the commit
each floor must be at the allocator port and the run of that epoch must sum
it. Every second round commits in the last cycles of an epoch.

The `lock_pending` test writes every `LIM` register, commits and sets
`LOCK.LIM` while all three groups are pending. It then writes every `LIM`
register again, whole and in byte lane 0, before each boundary, and checks
that every write is refused and that each group applies the values written
before the lock. Because only a reset clears the lock and it also resets
the shadows, a write refused by the lock alone cannot be seen in a shadow.

The `dvfs` bench drives the sequencer of the build with regulator and PLL
models that follow the device rules of the specification, and loads targets
and level targets through `i_target_valid`. For every regulator its model
keeps the handshake engine's state and cycle count, the mode, the low bound,
the hold after an acknowledge and the level target. In every cycle the bench
decides from the model whether a move starts and with which index and level,
before the ports of that cycle update the model. A move started with the
acknowledge low must raise the request in the next cycle with its guardband
code. A request that rises from Idle with no move due, or a request, error
flag or retry that differs from the engine model, fails the test in the cycle
it shows. A start made with the acknowledge high moves the engine to Low with
the request held, and no port shows it until the acknowledge falls, so only
in that case does the bench compare its decision with `vstart` of
`lat_dvfs_core`. The random tests with levels fail unless an acknowledged
move saturated at 255 and a recovery repeated a level whose code differs from
that of the level target. With a copy of `lat_dvfs_vdom` whose move ignores
the level target, `rail_random_levels` fails at cycle 4,107, in the fifth of
its 40 random epochs, where regulator 3 does not start a level-only move in
epoch cycle 0.

The `dvfs_fdom` bench drives one frequency domain with a PLL model and
grants of its own timing, which the sequencer bench and the top level do
not reach. A lock whose command is left waiting must hold back the next
request until the cycle after the grant, and the request must then rise in
the cycle after that with the code of the new target. A retry after a
timeout in Fall that is acknowledged in the grant cycle of the waiting
command must keep the command up with its index until a second grant.

## Design assertions

Several units carry concurrent assertions that every simulation checks. Those
of the throttle tree, the telemetry tree, the droop sequencer and the DVFS
sequencer are described with their proofs under `dv/formal/`.

| Unit | Asserts |
|---|---|
| Top level (`lat_pmc`) | A crossing that the sequencer sees in cycle `u` puts every port of each group in its scope at least at its severity in `u+4` (a lower bound, where the `droop_latency` and `warn_latency` proofs state the exact level and cycle, which the droop model checks in simulation), a warning flag seen in `u` puts every port of each group in its warning scope at least at `WARN_LEVEL` of `u` in `u+4`, and a port never rises in `u+4` when its group had no crossing, escalation, current trip or warning floor above its level in `u` |
| Limit averager (`lat_limit_avg`) | Its three outputs match a model of the update rule in every cycle, and each state stays within `[0, M]`. The `o_valid` pulse has no assertion of its own, because its rule is the flop that delays `i_est_valid` |
| Early droop warning (`lat_droop_warn`) | Each average equals, in every cycle, the average step restated in plain arithmetic from the port rates of two cycles before and the shifts in force (0 in cycles 0 and 1 after reset, `256 r(0)` in cycle 2), and each flag equals the flag table restated from the averages, the enable, the rise and re-arm codes, the group's blanking count and a hold count of the assertion's own, which together are the `warn_trip` proof's statement as concurrent assertions. The flag table holds the rules that a flag rises only when enabled, with a non-zero rise code, its group's blanking count at 0 and `D >= 256 R`, stays high for at least `hold + 1` cycles unless the enable or rise code drops it, and drops in the cycle after either is 0. Each average stays at or below 15360, each trip earns at most one hit, and the three pulses match the statistics rules, restated from the flag, the crossings and the window in force |
| Guardband (`lat_guardband`) | Every level stays in the range of the limits in force, changes only in the cycle after a boundary, falls only to `GB_MAX` or by one at a period end after `GB_CALM` calm periods, and rises only to `GB_MAX` on a severe flag, by one on a count at `GB_HIGH`, to the effective minimum or to `GB_MAX` with the adaptation off, which is the `gb_level` proof's statement. A count moves by at most one between boundaries and holds at 255, counts, flags and calm counts stay 0 while the adaptation is off, every domain level is the highest of its clusters, and the pulses come only in the cycle after a boundary |
| Budget allocator | A run starts no later than epoch cycle 362, every phase of the phase table begins and ends at its cycle from `t0`, `o_valid` comes exactly 320 cycles after a run starts and by epoch cycle 700, no run is in progress at an epoch boundary, `o_target` changes only in an `o_valid` cycle, every gated domain has target P0, and the final total (rail-priced in the rail build) is at most `E` whenever `R >= 0` outside manual mode |

The epoch cycles 362 and 700 are limits with margin. The schedule of the
interface specification puts the grant at epoch cycle 325 and the targets at
645.

### Checks inside generate loops

Verilator 5.052 was seen to apply the antecedent of a `|=>` check in one
iteration of a generate loop to the check of another iteration, in a small
example that is not kept. New checks inside generate loops therefore read
flops instead of `|=>` or `##n`, as those of `lat_droop_warn` and the source
checks of `lat_pmc` (`a_droop_at_ports`) do.

The older checks inside generate loops that use `|=>`, `##n` or `$past` are
listed below. Each was shown to fire on a fault planted in a copy of the
design in one iteration other than 0, and in every run the first failing
assertion was the check of that iteration alone, so the checks are kept as
they are. The fault of `a_req_held` is in the unit bench's requester in the
copy, because that check watches the tree's inputs. The copies are not kept,
and a cycle or tick is counted from the start of the simulation.

| Check | File | Planted fault | Test | Result |
|---|---|---|---|---|
| `a_req_held` | `lat_thr_tree.sv` | Requester 5 changes its P-state while it waits for a grant | `thr_tree:random_n16`, `random_n64` | Fired in `g_req_sva[5]`, cycles 8 and 10 |
| `a_req_served` | `lat_thr_tree.sv` | Requester 5 is left out of the arbiter's masked requests, so it waits until no other requester is at or after the pointer | `thr_tree:random_n16`, `random_n64` | Fired in `g_req_sva[5]`, cycles 20 and 72 |
| `a_level_update` | `lat_thr_tree.sv` | The update bit of core 37 stays low | `thr_tree:random_n16`, `random_n64` | Fired in `g_port_sva[37]`, cycles 10 and 9 |
| `a_level_follows_group` | `lat_thr_tree.sv` | Core 37 takes the level of cluster 13 (group 3) with a matching update bit | `thr_tree:random_n16`, `random_n64` | Fired in `g_port_sva[37]`, cycles 10 and 25 |
| `a_epoch_follows` | `lat_thr_tree.sv` | Core 37 takes the epoch strobe from stage 1, one cycle early | `thr_tree:random_n16`, `random_n64` | Fired in `g_port_sva[37]`, cycles 5 and 5 |
| `a_pstate_lands` | `lat_thr_tree.sv` | Core 37 lands the P-state with bit 0 inverted | `thr_tree:random_n16`, `random_n64` | Fired in `g_port_sva[37]`, cycles 6 and 9 |
| `a_pstate_elsewhere` | `lat_thr_tree.sv` | Core 37 also lands a command addressed to core 36 | `thr_tree:random_n16`, `random_n64` | Fired in `g_port_sva[37]`, cycles 72 and 112 |
| `a_pstate_held` | `lat_thr_tree.sv` | Core 37 takes the P-state of a command to its cluster without an update | `thr_tree:random_n16`, `random_n64` | Fired in `g_port_sva[37]`, cycles 72 and 112 |
| `a_count_step` | `lat_regs_warn.sv` | Counter 22 (`WARN_HIT(6)`) drops a pulse in the cycle of its clear | `regs:warn_counters` | Fired in `g_count_check[22]`, cycle 519 |
| `a_thr_level_with_update` | `lat_pmc.sv` | `o_core_thr_update[37]` stays low at the top level | `droop_during_vramp` (rail) | Fired in `g_core_check[37]`, tick 3736, as the port monitor reported the missing update |
| `a_vreg_code_held` | `lat_pmc.sv` | `o_vreg_code[2]` changes bit 0 from the second cycle of every request | `droop_during_vramp` (rail) | Fired in `g_vreg_check[2]`, tick 336, as the regulator check reported the code change |
| `a_pll_code_held` | `lat_pmc.sv` | `o_pll_code[5]` changes bit 0 from the second cycle of every request | `droop_during_vramp` (rail) | Fired in `g_pll_check[5]`, tick 312, as the PLL check reported the code change |

The runs used the seeds of the test list (3 and 4 for the two tree tests,
21 and 42 for the others) with the fault switched on by a plusarg that only
the copy reads. Without a plusarg, the same copies passed the same tests.
The copies with the planted faults are not kept in the repository, so these
results cannot be reproduced from the tree.
Checks in modules that are instanced inside a generate loop of their parent,
such as the handshake engines of the DVFS sequencer, were not part of this
review.

## Gate-level checks

`make gls VARIANT=rail` (or `ivr`) runs two checks on the netlist that
`make synth` writes to
`build/synth/<variant>/results/asap7/lat_pmc_<variant>/base/1_2_yosys.v`.
They are not part of CI. The target runs `make synth` first when that
netlist is missing. `NETLIST=<file>` points it at another netlist, and
`GLS_CHECK=top` or `GLS_CHECK=reset` runs one check only. Use
`BUILD_JOBS=2` on a shared machine. Results and logs are written to
`build/gls/<variant>/`, and the target fails when either check fails or
cannot run.

The two checks see the cells in different forms. The reset check simulates
the platform's cell models from `$FLOW_HOME/platforms/asap7/verilog/stdcell`
(the `*RVT*.v` files and `empty.v`) in Icarus with zero delay. Icarus
ignores the specify blocks and prints a `sorry` line for each `ifnone` path
of `DFFASRHQNx1`, which the netlist does not use. The flops are the models'
own UDPs. The top-level tests run under Verilator on a copy of the netlist in
which yosys has replaced every cell with its Liberty function, because
Verilator cannot build the cell models at this size (see Figures).

### Netlist top-level tests

`dv/gls/run_gls.py` first runs one yosys call on the netlist. It reads the
Liberty files of the slow corner that synthesis maps to
(`$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_<family>_RVT_SS_nldm_*`
for the `AO`, `INVBUF`, `OA`, `SEQ` and `SIMPLE` families) with
`read_liberty -ignore_miss_func`, so every cell becomes a module of plain
gates and flops rather than a blackbox. It then reads the netlist, flattens
it under `lat_pmc`, removes the wires left inside the cells and writes
`build/gls/<variant>/top/netlist_flat.v`. This file is generated at run time
and is never committed. The step fails, and no test runs, when any of the
following holds:

- a cell of the netlist has no function in the Liberty files (the clock
  gates `ICG*` are such cells, and the netlist uses none),
- a cell instance is left after flattening, or `check -assert` finds a
  driver problem,
- the flattened netlist holds a cell type other than the generic gates and
  positive or negative edge flops,
- the number of flops differs from the number of flop cells in the netlist.

The ASAP7 flops have no reset pin, and synthesis has placed the synchronous
reset in their D logic, so each `DFFHQx4` becomes one plain flop and the
reset stays in the gates in front of it. The cell counts before and after
are kept in `cells_before.txt` and `cells_after.txt`, and the yosys log in
`flatten.log`.

The script then writes a file list of the two build packages and the
flattened netlist, and calls `dv/run_tests.py --gls` with it. The runner
builds the same top-level bench, test classes, monitors and post scripts as
on the RTL, with `LAT_GLS` defined and without link-time optimisation. The
file list also passes `--output-groups 0`, so every generated C++ file is
compiled on its own, and compiles the model code at `-O1`. By default
Verilator joins the files into one per build job, and each of those needs
several GB and hours to compile at this size. Every flop starts from a
seeded random value, as on the RTL. The tests run one at a time, with their
wall-clock limits multiplied by 40. Each step of this check stops when the
machine has less than 3 GB of available memory (`--min-free-gb`), and a
stopped step fails the check.

No test of the list is checked by both the droop model and the reference
model, so two tests are run, a third resets the block around the
allocator run, and two more run the early droop warning:

| Test | Reason |
|---|---|
| `droop_during_vramp` | Crossings on every group while a regulator slews and a PLL waits for its lock. The test checks level 2 exactly 6 cycles after each crossing, the droop model checks every `THR` line at the core ports, and the handshake checks and safety monitor run throughout |
| `ep_random_a` | 20 epochs of the whole epoch loop with the epoch-group settings, limits, gating and activity changed by register writes every epoch. Telemetry, estimator, averages, PI loop, allocator, P-state commands and DVFS handshakes all run, and `ep_check.py` compares every result register with the reference model bit for bit, the estimator included |
| `ep_alloc_reset` | Resets before, inside and at the end of allocator runs, with every segment after a reset checked against the reference model by `ep_reset_check.py` |
| `warn_steady_one_trip` | One warning on a steady full-rate load, with the averages, the trip, the floor at every port 7 cycles after the sample, the blanked release ramp and the counters checked by the droop model |
| `warn_droop_ramp_floor` | A droop ramp from level 6 under a held warning, stepping one level per dwell down to the warning floor and to 0 after the re-arm, checked at the ports and by the droop model |

`GLS_TESTS=<regex>` runs other top-level tests instead.

The following are left out of the netlist build, because they name signals
inside the RTL:

| Left out | How |
|---|---|
| The cover modules of `dv/cover/lat_cover_bind.sv`, bound to `lat_droop_seq`, `lat_cur_therm`, `lat_thr_tree`, `lat_tlm_tree`, `lat_cap_ctrl`, `lat_alloc_level`, `lat_alloc_promote`, `lat_dvfs_hs`, `lat_dvfs_vdom`, `lat_dvfs_fdom`, `lat_regs`, `lat_evt_log`, `lat_regs_evt`, `lat_alloc_rail` and `lat_alloc_ivr` | The runner refuses `--coverage` with `--gls`, so the bind file is never compiled |
| The assertions and their checker flops under `` `ifndef SYNTHESIS `` in the RTL files | Synthesis drops them, so the netlist has none |

The top bench itself names no signal inside the design. Every check it makes
works on the ports: the APB agent, the port monitor, the regulator and PLL
handshake checks, the DVFS safety monitor and the post scripts. With
`LAT_GLS` the bench only adds a line to `sim.log` that names the netlist. A
reference to an internal signal added to the bench must go under
`` `ifndef LAT_GLS ``.

### Reset from X

`dv/gls/lat_gls_reset_tb.sv` runs the netlist in Icarus. Every flop and net
starts at X. The bench holds `i_rst_n` low for one cycle, because the
specification resets the whole block at the first reset edge, and then
releases it. The script makes three runs of the bench, each from X again:

| Run | Cycles | Inputs |
|---|---|---|
| idle | 2,048 | APB idle, detector codes at 48, no telemetry, sensors or acknowledges |
| read | 64 | As idle, with an APB read of `DRP_EVENT_LOG` (0xEC0), whose entries are flops without reset, set up in cycle 0. `--read-addr` of `run_gls.py` reads another address |
| loop | 5,120 | The epoch loop programmed over APB, with telemetry, sensor samples and device acknowledges, described below |

Every run checks these outputs in the reset cycle and in every cycle from
cycle 0:

`o_pready`, `o_pslverr`, `o_irq`, `o_core_thr_update`, `o_core_thr_level`,
`o_core_pstate_update`, `o_core_pstate`, `o_core_epoch`, `o_vreg_req`,
`o_pll_req` and `o_prdata`

Every group with an X or Z bit is an error. The regulator and PLL codes are
not reset and load only at a start, so they may be X until the first start
after power-up. `o_vreg_code` and `o_pll_code` are therefore checked port by
port. A port's code with an X or Z bit is an error in every cycle in which
its request is not 0, and in every cycle from the one in which its request
first rises. The end of the log gives the number of ports whose request rose
and of the port cycles checked. The state of every group is printed in the
reset cycle, in cycle 0 and in the last cycle. The read run also checks
`o_pready`, `o_prdata` and `o_pslverr` in its access phase.

#### Loop run

The loop run starts every unit of the epoch chain from the state that reset
left, so that the flops without reset inside the estimator, capping
controller, allocator and DVFS sequencer are written by real runs before
their results are read. The script generates the register addresses of the
build from the register header into `lat_gls_regs.svh`, and the bench
writes these settings from cycle 0, in this order:

| Register | Value |
|---|---|
| `DVFS_CTRL` | 1 (sequencer enabled) |
| `LIM_ENABLE`, `ALLOC_MANUAL` | 0x7 and 0 (the three power limits, automatic targets) |
| `LIM_FAST_MW`, `LIM_SHORT_MW`, `LIM_LONG_MW` | 170,000, 160,000 and 150,000 mW |
| `EST_WEIGHT(8q + e)`, `EST_LEAK(8r + c)` | 200 + 40q + 10e, and 300 + 20r + 10c |
| `EST_DYN_SCALE`, `EST_LEAK_SCALE` | 0x4000 and 0x8000 |
| `ALLOC_FLOOR_MW(k)` | 500 mW a cluster (rail) or 125 mW a core (ivr) |
| `ALLOC_PCOEF(q)`, `ALLOC_VSQ(q)` | 1,000 + 400q, and 20,000 + 3,000q |
| `LIM_COMMIT` | 1, after which `LIM_PENDING` must read 0x7 |

Every write must complete without `PSLVERR`, and the commit must end before
cycle 1,024. The epoch group then applies at cycle 1,024 and the short group
at cycle 4,096. The long group applies at cycle 16,384, after the end of the
run, so the long limit stays at its reset value throughout.

Cores 5 and 60 to 63 are power-gated, so cluster 15 of the rail build and
domains 5 and 60 to 63 of the ivr build are absent, and cluster 1 of the
rail build has three cores. Every other core sends a beat in each of its
four slots of every epoch, with both counts between 585 and 1,351 and
changing with the core, the beat and the epoch. Every rail sends a current
sample and every cluster a thermal code at epoch cycle 512. The regulator
model raises its acknowledge 8 to 11 cycles after its request rises and the
PLL model 5 to 8 cycles after, and both drop it 3 cycles after the request
falls.

The estimator's first result is due at epoch cycle 292 of epoch 1 (cycle
1,316). The bench reads every result word of the register map once before
that and reports any X without failing. From cycle 1,316 to the end it reads
them again in a loop, one pass after another:

- `RESULT_STATUS`, `EST_TOTAL_MW`, `EST_DYN_MW`, `EST_LEAK_MW`,
  `AVG_FAST_MW`, `AVG_SHORT_MW`, `AVG_LONG_MW`,
- `CAP_GRANT_MW`, `CAP_INTEG_LO` and `_HI`, `CAP_HEADROOM`, `CAP_STATUS`,
- `ALLOC_FLOOR_SUM_MW`, `ALLOC_STATUS` and every `ALLOC_TARGET` entry,
- `DVFS_STATUS`, `DVFS_VREG_ERR_LO` and `_HI`, `DVFS_PLL_ERR_LO` and `_HI`,
  and every `DVFS_VIDX` and `DVFS_FIDX` entry.

A pass takes 110 cycles in the rail build and 422 in the ivr build, and each
pass prints the values it read. A read from cycle 1,316 on with an X or Z
bit, any transfer that answers `PSLVERR`, and X on `o_prdata` outside the
access phases of the reads before cycle 1,316 fail the run. The first unknown
read also writes the flops at X in that cycle to `x_flops_loop_first_x.txt`.
The run must also show that the loop ran, so it fails when:

- no P-state command landed at a core port,
- no allocator result (`ALLOC_TARGET`, `ALLOC_FLOOR_SUM_MW` or
  `ALLOC_STATUS`) changed between two reads of it,
- no `DVFS_FIDX` entry changed,
- no regulator request or no PLL request rose,
- `RESULT_STATUS` did not read 0xF at its last read,
- no whole pass was read from cycle 1,316 on.

The run covers the results of epochs 1 to 4, so the whole loop, from the
estimator to the P-state commands that the new targets cause, runs three
times after the first result. At the end of each epoch the bench prints the
flops still at X and the P-state landings and requests counted so far.

#### Flop census

Flops without reset may hold X inside the block. The check is that no X
reaches an output or a result register. To show that the flops really start
at X, the script generates a census task from the netlist that reads the
output of every sequential cell instance. The bench fails unless every flop
is X before the first clock edge, and prints the number still X after the
reset edge and at the end. The flops left at X at the end are listed by
instance and output net in `build/gls/<variant>/reset/x_flops_<run>.txt`.

To follow an X through a run, you can start
`build/gls/<variant>/reset/reset.vvp` with `vvp -n` and the plusargs of the
run from its log, and add `+CENSUS_FROM=<cycle>`, `+CENSUS_TO=<cycle>`,
`+CENSUS_STEP=<cycles>` and `+CENSUS_PREFIX=<path>`, which list the flops at
X in those cycles in `<path>_<cycle>.txt`. `+GATED=<hex>` power-gates another
set of cores in the loop run.

### Figures

These figures were measured on the netlists of `make synth` of the present
RTL, with the present bench: `make gls VARIANT=rail`, and for the ivr build
`make gls VARIANT=ivr`, whose reset check passed and whose netlist bench
build was stopped twice by the script's memory guard beside layout runs,
and then `make gls VARIANT=ivr GLS_CHECK=top BUILD_JOBS=4` on the same
netlist. That last build reused the compiler cache of the stopped builds.
The machine was shared with layout runs, so the times are longer than on an
idle machine.

| Step | rail | ivr |
|---|---|---|
| `make synth` (wall clock of the whole target) | 316,502 cells, 12 min 26 s, 1.5 GB | 493,243 cells, 19 min 2 s, 2.2 GB |
| Netlist | 31,914 flops | 50,282 flops |
| yosys cell flattening | 106 s, 3.29 GB | 148 s, 5.11 GB (160 s in the reset run) |
| Verilator build of the flattened netlist bench | 794 s, 3.98 GB | 452 s, 6.09 GB |
| Netlist test runs (`droop_during_vramp`, `ep_random_a`, `ep_alloc_reset`, `warn_steady_one_trip`, `warn_droop_ramp_floor`) | All passed, 104 s | All passed, 190 s |
| Icarus compile of the reset bench | 28 s, 3.30 GB | 42 s, 5.13 GB |
| Idle run, 2,048 cycles | Passed. Every flop X before the first edge, 7,558 still X after the reset edge, 2,528 at the end (the 2,368 `u_evt_log` entries and the 160 regulator and PLL code flops, whose requests never rose), 132 s | Passed. 9,095 X after the reset edge, 3,392 at the end (2,368 `u_evt_log` entries and 1,024 code flops), 210 s |
| Read run, 64 cycles | Passed. `DRP_EVENT_LOG` read in cycle 0 returns 0 with `PSLVERR` low, 4,593 X at the end, 26 s | Passed, the same read, 6,494 X at the end, 40 s |
| Loop run, 5,120 cycles | Passed. 313 writes, 1,870 reads from the first result on, none unknown, in 34 passes. 292 P-state landings up to P5, 19 regulator and 73 PLL requests, all acknowledged, and the codes of all 4 regulator and 16 PLL ports known from their first rise (19,228 and 77,088 port cycles checked). 2,368 X (`u_evt_log` only) from the end of epoch 1 on, 390 s | Passed. 361 writes, 1,899 reads from the first result on, none unknown, in 9 passes. 283 P-state landings up to P5, 283 regulator and 283 PLL requests, all acknowledged, and the codes of all 64 regulator and 64 PLL ports known from their first rise (307,744 and 308,352 port cycles checked). 2,368 X (`u_evt_log` only) from the end of epoch 1 on, 562 s |

The loop run of the ivr netlist failed before the ivr level search's running
sum and the ivr front's pricing accumulator were given a reset. The first
allocator run after reset then published X in every `ALLOC_TARGET`,
`ALLOC_FLOOR_SUM_MW` and `ALLOC_STATUS`, and the X reached the regulator and
PLL ports and, through the floor sum, the capping results. Each accumulator
is replaced by the first beat of every pass in the RTL, but the synthesized
adder carried the power-up X past that select in four-state simulation.

The netlists could not be built with the cell models under Verilator. That
build of an older rail netlist was stopped after 32 minutes with
`verilator_bin` at 6.4 GB and two compilers at 3.8 GB each.
