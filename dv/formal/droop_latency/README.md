# Droop latency proof

The proof checks the droop target of the requirements: a crossing reaches
every affected throttle port exactly six cycles after the sample in which it
crosses, and every affected port changes in the same cycle. It instantiates
the front end (`lat_droop_fe`), the response sequencer (`lat_droop_seq`) and
the throttle tree (`lat_thr_tree`) with the connections and the `NREQ` of
`lat_pmc`. The wrapper `lat_droop_latency_fv` adds a cycle model of the
droop sections of the interface specification, the register rule for the
settings and the checks.

## Inputs

| Input | In the proof |
|---|---|
| `i_drp_code` | Free in every cycle |
| `i_rst_n` | Low in the first cycle, then free |
| Droop settings (`drp_cfg_t`) and `cur_level` | Free under the register rule below |
| Rail-current trip and hold | Free in every cycle. `lat_cur_therm` is not part of the proof |
| Early warning flags (`i_warn` of the sequencer) | Free in every cycle. `lat_droop_warn` is not part of the proof |
| `WARN_SCOPE` and `WARN_LEVEL` | Free under the register rule below |
| Epoch strobe, P-state requests and commands, timebase | Free. They do not reach the throttle lane |

The register rule follows the APB write of a Direct register. At most one
register changes from one cycle to the next (`DRP_THRESH(k)` with its trip
and re-arm codes, `DRP_FILTER`, `DRP_SCOPE`, `DRP_RELEASE_DWELL`, one
`DRP_SEV_DEPTH(i)`, `CT_CUR_LEVEL`, `WARN_SCOPE` or `WARN_LEVEL`), and two
changes are at least two cycles apart. In the cycle after a reset cycle
every setting is free, which includes the reset values. The other
`ct_cfg_t` and `warn_cfg_t` fields are free, because the sequencer does not
read them.

## Model

In the cycle of each sample the wrapper computes `below`, `rearm`, `depth`,
`level`, `cross` and `tripped` of every cluster from the definitions of the
front-end section, with its own tripped state and two-sample below history
and the settings of that cycle. The results and the scope of the sample
reach the model channels two cycles later. There each group applies the
first matching row of the channel update table with the warning floor
(section Early droop warning, Sequencer floor), with the release dwell,
`cur_level`, current trip and hold, warning flags, `WARN_SCOPE` and
`WARN_LEVEL` of that cycle. The channel level then
passes three stages to the ports, as the throttle lane of the tree section
specifies.

## Properties

| Check | Statement |
|---|---|
| Port level | In cycle `t+6` every core port shows its group's model level after sample `t` |
| Port update | `o_core_thr_update` is high exactly in the cycles where that level differs from the cycle before |
| Accepted crossing | For every group in the scope of a crossing that the model accepts in sample `t`, every core of the group is at `t+6` at least the crossing's severity, which is at least 1, and at `t+5` still at the level the channel held before the crossing. Its update bit is high at `t+6` when the severity is above that level |
| No source | A group whose channel cycle for sample `t` has no accepted in-scope crossing, no escalation, no current trip and no warning floor above its level has no port that rises at `t+6` |
| State | The front end's sample, history, trip and result registers, the sequencer's delayed scope, dwell counters and levels, and the first two tree stages equal the model's |

A crossing that the filter, the armed state or the trip code rejects is not
accepted, so it reaches a port only as the model says, through a later
accepted crossing, an escalation or a current trip. The state checks make the
properties inductive. They read internal names of the three units
(`u_fe.cross_nxt`, `u_seq.count_r`, `u_tree.s1_level_r` and others), so a
rename there stops the proof at elaboration.

The proof is k-induction of depth 7 with `smtbmc` and `yices`. The wrapper
keeps each channel response for four cycles and the front-end results for
two, and a depth of 7 lets the induction see every kept value computed from
a checked state. The cover file reaches, in 16 steps from reset, a crossing
that raises all 64 ports in the same cycle, a crossing accepted by the
filter in group scope that raises group 2 and leaves groups 0 and 1 alone,
a below sample rejected by the filter with no port changing six cycles
later, and a crossing that raises group 3 above a level held while a
warning floor is active.

## Running

`make formal VARIANT=rail` or `VARIANT=ivr` runs the task of the build
(`rail` or `ivr`) of `droop_latency.sby` and `droop_latency_cover.sby`. To
run this proof alone, use the runner's `--only` option, and give it a build
folder of your own:

```
python3 dv/formal/run_formal.py --variant all --only droop_latency --jobs 1 --build-dir build/droop_latency
```

## Results

Measured with the command above, one proof at a time, each build in its
own run.

| Task | Kind | Result | Wall time | CPU time |
|---|---|---|---|---|
| `droop_latency` `rail` | k-induction depth 7 (smtbmc yices) | Pass | 10.0 s | 18.2 s |
| `droop_latency` `ivr` | k-induction depth 7 (smtbmc yices) | Pass | 9.5 s | 16.5 s |
| `droop_latency_cover` `rail` | cover depth 16 (smtbmc yices) | All four reached, in steps 7, 8, 7 and 7 | 4.7 s | 5.4 s |
| `droop_latency_cover` `ivr` | cover depth 16 (smtbmc yices) | All four reached, in steps 7, 8, 7 and 7 | 4.2 s | 4.9 s |

Before the warning floor was added, a copy of the wrapper with the register
rule removed, so that every setting is free in every cycle, also passed the
`rail` task (32.8 s, 15.3 s CPU). That copy is not part of `make formal` and
was not run again with the floor.

## Planted faults

To show that the proof fails on a late throttle, a copy of the RTL was given
one more flop between the sequencer's level register and `o_level`. Step 0
is the reset cycle, and step 1 is cycle 0.

| Wrapper | Build | Result |
|---|---|---|
| As committed | rail and ivr | Fails in the base case at step 2. A current trip in cycle 0 raises the model level in cycle 1, and the check that `o_level` equals it fails |
| State checks removed | rail | Fails at step 5, the port level and update of every core of the tripped group, four cycles after the current trip |
| State checks removed, current trips held low (depth 9) | rail | Fails at step 7. A crossing in the sample of cycle 0 is expected at the ports in cycle 6, and the port level, the update and the accepted-crossing checks fail there |

These runs were made before the warning floor was added. With the floor,
a copy of the sequencer that leaves the floor out of the channel's target
(so a warning never raises a level) fails the `rail` task in the base case
at step 2, on the check that `o_level` equals the model level.

## Limitations

- The model follows the specification's pipeline register by register, so a
  misreading of the specification that the RTL shares would pass.
- `lat_cur_therm` is left out, so the proof covers a current trip from the
  sequencer input on and not the limiter's sample counting.
- `lat_droop_warn` is left out and its flags are free, so the proof covers
  the warning floor from the sequencer input on. The warning latency proof
  (`warn_latency`) covers the flags themselves.
- The two builds differ only in the number of P-state requesters, and that
  lane does not reach the throttle outputs, so both tasks prove the same
  throttle logic.
- The proof does not read the concurrent assertions of the RTL.
