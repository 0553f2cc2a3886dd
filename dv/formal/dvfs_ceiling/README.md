# DVFS ceiling proof

The proof checks the rule of the interface specification (DVFS sequencer,
Safe bounds) that a PLL code never exceeds the ceiling of its regulator,
whatever the VF table. It instantiates `lat_dvfs_core`, as the frequency proof
does, but places no rule on the content of a table. Any table that the
register block accepts is taken, including tables whose frequency codes fall
with the P-state and tables that put the ceiling below the code a PLL is
locked at.

## Shapes

The shapes are those of the frequency proof.

| Task | Build | `NVD` | `FPV` | `PS_MODE` |
|---|---|---|---|---|
| `rail` | rail | 1 | 2 | `PS_MODE_CLUSTER` |
| `rail_nvd2` | rail | 2 | 2 | `PS_MODE_CLUSTER` |
| `ivr` | ivr | 2 | 1 | `PS_MODE_CORE` |
| `ivr_fpv2` | ivr | 2 | 2 | `PS_MODE_CORE` |

`make formal VARIANT=rail` runs the `rail` and `rail_nvd2` tasks of
`dvfs_ceiling.sby` and `dvfs_ceiling_cover.sby`, and `VARIANT=ivr` runs the
`ivr` and `ivr_fpv2` tasks.

## Properties

The wrapper keeps the low bound `vlb` and the pending code `pend` of each
regulator by the table of safe bounds in the specification. Reset sets them
to 0 and 0xFF. A start to index `q` sets `vlb` to `min(vlb, q)` and `pend`
to `min(ceiling, vf[q].fcode)`, and an acknowledge sets `vlb` to the index of
the last start and `pend` to 0xFF. A start is internal to the regulator, so
its strobe (`vstart`) and index (`want_idx`) are read from the core. The
acknowledge is taken at the ports. The ceiling is `min(vf[vlb].fcode, pend)`
over the table held in the same cycle.

| Assertion | Checks |
|---|---|
| `a_request_ceiling` | While `o_pll_req[f]` is high, `o_pll_code[f]` is at most the ceiling of regulator `f/FPV` |
| `a_ceiling_port` | The core's ceiling link of each regulator equals the ceiling kept by the wrapper |
| `a_vlb_kept`, `a_pend_kept`, `a_req_idx_kept` | The regulator's `vlb_r`, `pend_fcode_r` and `req_idx_r` equal the bounds and the index kept by the wrapper |
| `a_held_code` | A PLL engine that holds a request holds a code at most the ceiling |
| `a_code_fhb` | The code of a PLL engine is at most the PLL's high bound `fhb` |
| `a_held_ceiling`, and the check after it | While a regulator holds a request to index `q`, its ceiling and the `fhb` of every PLL on it are at most `vf[q].fcode` |
| `a_vhs_state`, `a_vhs_idle`, `a_vhs_held`, `a_vreq_rise` and the `a_fhs_` and `a_pll_req_rise` checks | Each engine's state is a used code, it holds a request in Rise and Fall and none in Idle and Error, and its request is high exactly in Rise |
| `a_move_code` | While `o_vreg_req[d]` is high, `o_vreg_code[d]` is `min(255, vf[q].vcode + L * GB_STEP)` of its move, with `q` the index and `L` the level of the last start |
| `a_code_held` | While `o_vreg_req[d]` stays high, `o_vreg_code[d]` equals its value of the cycle before |
| `a_held_move_code` | A regulator engine that holds a request holds the code of its move |
| `a_level_target_kept`, `a_move_level_kept`, `a_mode_kept` | The regulator's level target, move level, boot and normal flags equal the records kept by the wrapper |
| guardband offsets | The core's registered offsets are the last `GB_STEP` times each level |

Only `a_request_ceiling` and `a_ceiling_port` state the ceiling rule, and
`a_move_code` and `a_code_held` the guardband code.

The wrapper keeps the guardband of each move from its own history
registers. The level target loads `i_gb_level` in every cycle in which
`i_target_valid` is high and resets to 0. The mode of each regulator follows
its ports (boot from reset until an acknowledge or an error flag, normal
from an acknowledge, fresh from an error flag). A start in fresh mode keeps
the level of the move before it, and any other start takes the level
target. The code is computed from the table and `GB_STEP` of the cycle in
which it is checked, which both stay constant while the core is busy. The
same rule runs in simulation as `a_move_code` of `lat_dvfs_vdom`, and the
code's stability while requested as `a_code_stable` of `lat_dvfs_hs`. The other
checks are invariants that make it inductive in one step, and the wrapper
gives the reason for each. A held request (the engine's `held_r`) is the one
that a retry can raise again without the checks of a start, and a held
request keeps the core busy, so the table cannot change under it.

The wrapper names registers and nets inside the core (`vstart`, `fhb`,
`ceiling`, `want_idx`, `vlb_r`, `pend_fcode_r`, `req_idx_r`, `known_r`,
`boot_r`, `level_target_r`, `req_level_r`, `gb_offset_r` and the engines'
`state_r` and `held_r`), so renaming one of them breaks the proof.

The rule holds for a code while it is requested. The code that an idle engine
still holds, and the frequency that a locked PLL runs at, can exceed the
ceiling once a table is taken that lowers `vf[vlb].fcode` below them, and
stay there until the PLL locks again. The engine's code is not reset, so a
code held through a reset can likewise exceed the ceiling after the reset,
`vf[0].fcode`, until the engine starts again. The invariants under the
`FORMAL` define in `lat_dvfs_fdom` bound the idle code from that start and
the locked frequency, so this proof does not set `FORMAL`.
With `FORMAL` set, a bounded run of the `rail` task (depth 20, smtbmc
bitwuzla) fails them at step 8, after a write in step 7 lowers `vf[0].fcode`
from 203 to 202 under two PLLs locked at 203.

## Environment

Targets, acknowledges, error clears, grants, the enable, reset, the epoch
position and the boot P-state are free, as in the frequency proof. The
timeouts are 3 cycles (regulator) and 2 cycles (PLL), and the request gap is
2 cycles. The table of the first cycle is free, and a table write carries any
voltage and frequency codes in all 16 entries. A write is taken only under
the `DVFS_VF` rule of the register block: the enable is low, the core is not
busy and no regulator or PLL error flag is set. The guardband levels are
free in every cycle. `GB_STEP` takes any value from 0 to 31 and changes only
in a cycle in which the enable is low and the core is not busy, its write
rule, which is the wrapper's one assumption.

The cover file shows that falling tables are reached and used. Each PLL locks
after a falling table was taken while it was locked, and after a taken table
that put the ceiling below its high bound. Each PLL requests while the pending
code sets the ceiling, and each regulator acknowledges after a falling table
was taken with one of its PLLs locked. Each regulator requests a code
saturated at 255 from a table code below 255 (`c_saturated`), and is
acknowledged in a recovery whose level differs from the level target
(`c_recovery_level`).

## Depth and run times

`make formal` runs the proof as k-induction of depth 1 with smtbmc and
bitwuzla, and the cover as a bounded search of depth 40 with smtbmc and
yices. The times below were measured with
`python3 dv/formal/run_formal.py --variant all --jobs 2` on a shared machine
whose load was between 12 and 17.

| Check | Engine | Depth | Result | Wall time | Process time |
|---|---|---|---|---|---|
| `dvfs_ceiling.sby rail` | smtbmc bitwuzla | k-induction, 1 | pass | 6.2 s | 4.5 s |
| `dvfs_ceiling.sby rail_nvd2` | smtbmc bitwuzla | k-induction, 1 | pass | 8.8 s | 7.2 s |
| `dvfs_ceiling.sby ivr` | smtbmc bitwuzla | k-induction, 1 | pass | 8.7 s | 7.3 s |
| `dvfs_ceiling.sby ivr_fpv2` | smtbmc bitwuzla | k-induction, 1 | pass | 7.1 s | 6.0 s |
| `dvfs_ceiling_cover.sby rail` | smtbmc yices | cover, 40 | all 9 reached | 9.1 s | 7.6 s |
| `dvfs_ceiling_cover.sby rail_nvd2` | smtbmc yices | cover, 40 | all 18 reached | 23.9 s | 20.3 s |
| `dvfs_ceiling_cover.sby ivr` | smtbmc yices | cover, 40 | all 12 reached | 10.9 s | 9.3 s |
| `dvfs_ceiling_cover.sby ivr_fpv2` | smtbmc yices | cover, 40 | all 18 reached | 22.0 s | 17.4 s |

The saturated requests are reached at step 8, the covers of falling tables
and of the pending code at steps 9 and 10, and the recoveries at step 17.

## Table writes during a domain error

The `rail_noref` and `ivr_noref` tasks set the wrapper's `ERR_REFUSE`
parameter to 0, which takes a table write also while an error flag is set.
`make formal` does not run them. You can run one with
`sby -f dvfs_ceiling.sby rail_noref` in this folder. Both pass with smtbmc
bitwuzla (k-induction, 1) in about 4 s, so neither rule rests on the error
refusal. An engine in error holds no request, and the rest of the core
must still be idle for the write to be taken.

## Fault check

To show that the proof can fail, it was run on a copy of the sequencer
sources in a build folder in which the ceiling of `lat_dvfs_vdom` leaves out
the pending code (`o_ceiling = i_vf[vlb_r].fcode`). The fault was never
applied to `rtl/`.

| Task | Wrapper | Engine | Check | Result on the copy |
|---|---|---|---|---|
| `rail`, `ivr` | this folder | smtbmc bitwuzla | k-induction, 1 | induction step fails on `a_ceiling_port`, no proof |
| `rail` | this folder | smtbmc bitwuzla | bounded, 20 | `a_ceiling_port` fails at step 7 |
| `ivr` | this folder | smtbmc bitwuzla | bounded, 20 | `a_ceiling_port` of both regulators fails at step 7 |
| `rail` | without `a_ceiling_port` and `a_pend_kept` | smtbmc bitwuzla | bounded, 20 | `a_request_ceiling`, `a_held_code` and the held `fhb` check of PLL 1 fail at step 8 |
| `ivr` | without `a_ceiling_port` and `a_pend_kept` | smtbmc bitwuzla | bounded, 20 | `a_held_code` and the held `fhb` check of PLL 1 fail at step 8 |

Each run took under 4 s. In the `rail` trace the table is falling, with
`vf[0].fcode` 146, `vf[8].fcode` 129, `vf[9].fcode` 0 and `vf[14].fcode` 16.
Both PLLs boot at P-state 9 (step 5), the boot P-state becomes 14, and in
step 7 the regulator requests and is acknowledged at P-state 14. The
pending code makes the ceiling 16 from step 7, but the faulty ceiling stays
at `vf[0].fcode`, so PLL 1 starts a move from P-state 9 to 8 in step 7. In
step 8 it requests code 129 against a ceiling of 16.

The guardband code was checked the same way, on three copies of
`lat_dvfs_vdom` in a build folder, each run as a bounded check of depth 30
(smtbmc bitwuzla) of the `rail` task. In each copy the k-induction step of
the proof fails as well.

| Fault in the copy | Wrapper | Result on the copy |
|---|---|---|
| The recovery takes the level target instead of the failed move's level | this folder | `a_held_move_code` and `a_move_level_kept` fail at step 16 |
| The recovery takes the level target instead of the failed move's level | without `a_held_move_code` and `a_move_level_kept` | `a_move_code` fails at step 16 |
| The code wraps above 255 instead of saturating | this folder | `a_held_move_code` fails at step 7 |
| The code wraps above 255 instead of saturating | without `a_held_move_code` and `a_move_level_kept` | `a_move_code` fails at step 7 |
| A start takes `i_gb_level` of its own cycle instead of the loaded level target | this folder | `a_held_move_code`, `a_move_code` and `a_move_level_kept` fail at step 7 |

The runs took from 7 s to 320 s of wall time, the longest being the
recovery fault without the two invariants.
