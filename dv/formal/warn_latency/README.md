# Warning latency proof

The proof checks the latency target of the early droop warning: a warning
trip of sample `t` reaches every throttle port of its scope at `t+7`, and
no other port. It is split at the W3 flag (`o_warn` of `lat_droop_warn`)
into two proofs, each on the units as `lat_pmc` wires them.

- `warn_trip.sby` proves the unit's own timing. The wrapper
  `lat_warn_trip_fv` holds `lat_droop_warn` and a cycle model of the
  section Early droop warning of the interface specification, and checks
  that the flag of sample `t` is in W3 at `t+3`.
- `warn_latency.sby` proves the path from the flag to the ports. The
  wrapper `lat_warn_latency_fv` holds `lat_droop_warn`, the response
  sequencer (`lat_droop_seq`) and the throttle tree (`lat_thr_tree`), with
  the connections and the `NREQ` of `lat_pmc`, and checks that a flag that
  rises in cycle `u` has raised every port of its scope at `u+4`.

Together they give `t+3+4 = t+7`. A flag rises only at a trip, because the
trip row of the flag table is the only row that sets a low flag.

Every simulation checks the same two statements as concurrent assertions.
`a_fast_step`, `a_slow_step` and `a_flag_table` of `lat_droop_warn` restate
the averages from the port rates and the flag table from the averages, so
the flag of sample `t` is checked in W3 at `t+3`. `a_warn_at_ports` of
`lat_pmc` checks only a lower bound at the ports, every port of the scope
at least at the warning level four cycles after the flag, and the droop
model checks the exact level and cycle at every port.

## Inputs

| Input | In the proofs |
|---|---|
| `i_issue_rate`, `i_core_pg` | Free in every cycle |
| `i_rst_n` | Low in the first cycle, then free |
| Warning settings (`warn_cfg_t`) | Free under the register rule below |
| Crossings (`i_cross` of the unit and the sequencer) | Free in every cycle. `lat_droop_fe` is not part of the proofs |
| Tripped state and severity of the front end | Free in every cycle (`warn_latency` only) |
| Rail-current trip and hold | Free in every cycle (`warn_latency` only). `lat_cur_therm` is not part of the proofs |
| `DRP_SCOPE`, `DRP_RELEASE_DWELL`, `CT_CUR_LEVEL` | Free under the register rule (`warn_latency` only). The other droop and limiter fields are free, because the sequencer does not read them |
| Group levels (`i_grp_level` of the unit) | Free in every cycle (`warn_trip` only). In `warn_latency` they come from the sequencer |
| Epoch strobe, P-state requests and commands | Free (`warn_latency` only). They do not reach the throttle lane |

The register rule follows the APB write of a Direct register. At most one
register changes from one cycle to the next (`WARN_CTRL`, `WARN_SCOPE`,
`WARN_LEVEL`, `WARN_SHIFT` with both shifts, `WARN_HOLD`, `WARN_BLANK`,
`WARN_WINDOW`, one `WARN_THRESH(k)` with its rise and re-arm codes, and in
`warn_latency` also `DRP_SCOPE`, `DRP_RELEASE_DWELL` or `CT_CUR_LEVEL`),
and two changes are at least two cycles apart. A setting that changes in
cycle `u` is the value in force from `u` on, so it acts as a write that
completed in `u-1`. In the cycle after a reset cycle every setting is free,
which includes the reset values.

## Trip timing model

In each cycle `lat_warn_trip_fv` sums the ungated issue rates of every
cluster and keeps the sum for one cycle (W1) with a valid flag. In the first
cycle in which W1 is valid both averages load `256 r`, and in every later
cycle they take `A - (A >> s) + (r << (8 - s))` with `fast_shift` and
`max(slow_shift, fast_shift + 1)` of that cycle (W2). The flag and hold
count of each cluster then follow the first matching row of the flag table,
with `D = F - S` from W2, the rise and re-arm codes, `enable` and `hold` of
that cycle and the blanking count of the cluster's group (W3). The blanking
count of each group loads `blank` in a cycle whose group level is below the
level of the cycle before, with the level before cycle 0 taken as 0, and
counts down otherwise. The trip decision is delayed by two cycles to the
trip pulse (W4).

| Check (`warn_trip`) | Statement |
|---|---|
| Averages | `o_fast` and `o_slow` equal the model averages through sample `t` at `t+2` |
| Flag | `o_warn` equals the model flag of sample `t` at `t+3` |
| Trip pulse | `o_trip_evt` equals the model trip of sample `t` at `t+4` |
| State | The unit's W1 rates and valid flag, its seed flag, hold counts, blanking counts, previous group levels and trip register equal the model's |

The state checks make the properties inductive. They read internal names
of `lat_droop_warn` (`rate_r`, `rate_valid_r`, `seeded_r`, `hold_r`,
`blank_r`, `level_prev_r`, `trip_r`), so a rename there stops the proof at
elaboration. The statistics window, credit, `o_hit_evt` and
`o_unwarned_evt` are not checked here.

## Flag to port properties

For every group `g` and cycle `u` the wrapper `lat_warn_latency_fv` records
whether a flag in warning scope of `g` rose in `u` (with `WARN_SCOPE` of
`u`), the floor `W` (`WARN_LEVEL` of `u` when an in-scope flag is high, 0
otherwise), the group level `L` of `u`, and whether the channel is quiet in
`u`. A channel is quiet when it has no in-scope crossing, no in-scope
tripped cluster with a severity above `L`, no current trip of its rail and
`W` is not above `L`, with the droop scope delayed by two cycles as the
sequencer delays it.

| Check (`warn_latency`) | Statement |
|---|---|
| Port level | In cycle `u+4` every core port shows its group's `o_level` of cycle `u+1` |
| Trip in scope | For a group with an in-scope flag rise in `u`, every port of the group is at least `W` in `u+4`, is still at `L` in `u+3`, and its update bit is high in `u+4` when `W` is above `L` |
| No other port | For a quiet group, no port is higher in `u+4` than in `u+3` |
| State | The sequencer's `o_level` in `u+1` is at least `W` of `u`, and at most `L` of `u` for a quiet channel. Tree stages 1 and 2 equal the group levels of the two cycles before |

A flag rise out of the scope of a group leaves that group quiet unless
another in-scope flag holds a floor above its level or a droop or current
source acts, so it changes none of the group's ports.

## Depth and results

`warn_trip` is k-induction of depth 4 and `warn_latency` k-induction of
depth 6, both with `smtbmc` and `yices`. The wrapper of `warn_latency`
keeps each record for four cycles, and a depth of 6 lets the induction see
each kept record computed from a checked state. The cover files reach, in
16 steps from reset, a trip in scope all that raises all 64 ports in one
cycle and a trip in group scope that raises the 16 ports of group 1 alone
while the other groups are quiet (`warn_latency_cover`), and in 20 steps
every flag high at once, a re-arm, and a rise held off by blanking
(`warn_trip_cover`).

Measured with the command below, one proof at a time.

| File | Task | Kind | Result | CPU time |
|---|---|---|---|---|
| `warn_trip.sby` | none, run with `--variant rail` | k-induction depth 4 (smtbmc yices) | Pass | 79.8 s |
| `warn_trip.sby` | none, run with `--variant ivr` | k-induction depth 4 (smtbmc yices) | Pass | 67.8 s |
| `warn_latency.sby` | `rail` | k-induction depth 6 (smtbmc yices) | Pass | 5.1 s |
| `warn_latency.sby` | `ivr` | k-induction depth 6 (smtbmc yices) | Pass | 5.6 s |
| `warn_trip_cover.sby` | none, `rail` | cover depth 20 (smtbmc yices) | All three reached, in steps 5, 5 and 4 | 4.0 s |
| `warn_trip_cover.sby` | none, `ivr` | cover depth 20 (smtbmc yices) | All three reached | 2.8 s |
| `warn_latency_cover.sby` | `rail` | cover depth 16 (smtbmc yices) | Both reached, in step 9 | 5.9 s |
| `warn_latency_cover.sby` | `ivr` | cover depth 16 (smtbmc yices) | Both reached | 4.7 s |

Step 0 is the reset cycle and step 1 is cycle 0, so step 9 is cycle 8, the
ports of a trip of sample 1, the earliest sample that can trip.

The unit proof does not depend on the build, so it runs once for
`--variant all`. Note that the two tasks of `warn_latency` differ only in
the number of P-state requesters, which does not reach the throttle lane.

## Planted faults

Each copy below was run in a build folder of its own and is not part of
`make formal`.

| Copy | Proof | Result |
|---|---|---|
| Trip model with the slow shift taken as `max(slow_shift, fast_shift)` | `warn_trip` | The induction step fails at depth 4 (status UNKNOWN), and a bounded check of depth 10 fails at step 4 on the slow average |
| Wrapper that checks the ports one cycle early, at `u+3` | `warn_latency` `rail` | Fails in the base case at step 5 on the no-other-port check |
| Sequencer that registers `i_warn` once more, in a flop with reset, before the floor | `warn_latency` `rail` | The induction step fails (status UNKNOWN) |
| Sequencer whose group scope also takes the flags of the next group's clusters | `warn_latency` `rail` | The induction step fails (status UNKNOWN) on the check that a group with no flag in scope does not rise |

From reset the earliest flag is high in step 5 and first moves a level in
step 6, beyond the steps 0 to 5 of the base case, so the base case does not
reach a warning.
A fault on the warning path therefore shows as a failed induction step, with
status UNKNOWN, which `make formal` counts as a failure like any other. The
cover file is what shows a trip reaching the ports from reset.

## Running

`make formal VARIANT=rail` or `VARIANT=ivr` runs the proofs of this folder
with the rest. To run them alone, give the runner a build folder of your
own:

```
python3 dv/formal/run_formal.py --variant all --only warn_latency --jobs 1 --build-dir build/warn_latency
```

## Limitations

- The trip model follows the specification register by register, so a
  misreading of the specification that the RTL shares would pass.
- The proofs meet at `o_warn`. Neither reads the averages' effect on the
  ports in one run.
- The front end and `lat_cur_therm` are left out, so crossings, tripped
  state, severities and current trips and holds are free inputs.
