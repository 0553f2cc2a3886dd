# DVFS frequency ceiling proof

The proof checks the requirement that frequency never exceeds the entry of
the voltage-frequency table for the currently acknowledged voltage. It
instantiates `lat_dvfs_core` itself, so the core's per-domain wiring (the
table and settings fan-out, the regulator-to-PLL links and the port arrays)
is part of what is proved. The wrapper `lat_dvfs_freq_fv` adds only the
register block's write rule for the table, the environment assumptions and
history registers that watch the core's ports.

## Shapes

Each build runs the shape of its own sequencer at small size, and a second
shape with two regulators of two PLLs each.

| Task | Build | `NVD` | `FPV` | `PS_MODE` |
|---|---|---|---|---|
| `rail` | rail | 1 | 2 | `PS_MODE_CLUSTER` |
| `rail_nvd2` | rail | 2 | 2 | `PS_MODE_CLUSTER` |
| `ivr` | ivr | 2 | 1 | `PS_MODE_CORE` |
| `ivr_fpv2` | ivr | 2 | 2 | `PS_MODE_CORE` |

`make formal VARIANT=rail` runs the `rail` and `rail_nvd2` tasks of
`dvfs_freq.sby` and `dvfs_freq_cover.sby`, and `VARIANT=ivr` runs the `ivr`
and `ivr_fpv2` tasks. The `# rail tasks:` and `# ivr tasks:` lines at the top
of each file name them for the runner.

The wrapper places PLL `f` on regulator `f/FPV`, as the specification does.
In the `rail` and `ivr` shapes one of the counts is 1, so `f/FPV` and `f%NVD`
name the same regulator and a core wired by the wrong rule would still pass.
The two shapes with `NVD` and `FPV` both 2 put PLLs 1 and 2 on different
regulators under the two rules, so they catch such a core (see the mapping
check below).

## Properties

The wrapper records, from the core's ports only, whether each regulator is
in normal mode (set by an acknowledged request, cleared by its error flag),
the code of each PLL's last lock, and the lowest voltage that each regulator
may be at. That voltage is kept as a table index. It is 0 at reset release,
because a regulator holds at least `vf[0].vcode` then whatever boot P-state
is written later. A request to a lower voltage counts from its rise, because
the regulator may move before it acknowledges or stop part way, and any
acknowledged request sets the index to its own. A regulator code carries the
guardband of its move, so the index of a code is the highest table row at or
below it (`min(15, code / 8)` with the fixed voltage codes below).

| Assertion | Checks |
|---|---|
| `a_locked_fits` | While its regulator is in normal mode, the last locked code of a PLL is at most `vf[o_vidx].fcode` of that regulator |
| `a_request_ceiling` | A PLL request carries a code at most the ceiling `vf[vlb].fcode` of its regulator |
| `a_request_voltage`, `a_locked_voltage` | A PLL request and the last lock of a PLL are at most the table frequency of the lowest voltage its regulator may be at, boot requests included |
| `a_vlow_record`, `a_vcode_record` | The low bound is at most the port record of the lowest voltage, and a requested or held regulator code is `8*q + L*GB_STEP` of its requested index `q` and level `L` |
| `a_vhs_state`, `a_vhs_idle` | Each regulator engine's state is a used code, and it holds no request in Idle or Error |
| guardband offsets | The core's registered offsets are the last `GB_STEP` times each level |
| `a_mode_record`, `a_lock_record` | The port records match the domains' own registers |
| `a_vreq_rise`, `a_pll_req_rise` | Each request port is high exactly while its handshake engine waits for the acknowledge |
| table order | Every pair of held table entries is in order |

The checks are immediate assertions, so k-induction sees each of them in
every step. Together with the invariants under the `FORMAL` define in
`lat_dvfs_vdom` and `lat_dvfs_fdom` they make the properties inductive in one
step. The engine's code is not reset, so the invariant of `lat_dvfs_fdom`
bounds a PLL engine's code by the ceiling only from its first start after
reset, and before that start it holds no request. The table order is stated for every pair of entries rather than for
neighbours only, because the solver would otherwise have to chain the order
across the table to compare two indices. With neighbours only, the yices
induction step of the rail task took 449 s of process time instead of 313 s.

The concurrent form of the ceiling rule that Verilator runs is `a_locked_fits`
in `lat_dvfs_fdom`. It is held back, until the PLL locks again, from a taken
table write that puts the ceiling of its regulator below the PLL's high bound,
and from any fall of the ceiling below that bound while the frequency codes of
the table decrease somewhere. Under the table rule of this proof neither case
arises, so both state the same rule. The specification leaves the rule to
firmware, and once a table breaks it the design no longer guarantees the
ceiling.

The wrapper's `a_locked_fits` reads only the core's ports and the table. The
other checks and the table rule below name registers inside the core (`fhb`,
`ceiling`, `vlb_r`, `known_r`, `req_idx_r`, `req_level_r`, `gb_offset_r`,
`locked_once_r` and the engines' `state_r` and `held_r`), so renaming one of
them breaks the proof.

## Environment

Targets, acknowledges, error clears, grants, the enable, reset, the epoch
position and table writes are free. The boot P-state is held in a register
that resets to 0 and takes any value in any cycle after reset, as
`DVFS_BOOT_PSTATE` does. The timeouts are 3 cycles (regulator) and 2 cycles
(PLL), and the request gap is 2 cycles. The voltage codes are fixed at
`8*q`. The guardband levels are free in every cycle, and `GB_STEP` takes any
value from 0 to 31 but changes only in a cycle in which the enable is low
and the core is not busy, which is its write rule. With the voltage codes at
most 120 and a guardband of at most 93 codes, no code of this proof
saturates. The ceiling proof covers saturation.

A table write is taken only under the `DVFS_VF` rule: the enable is low, the
core is not busy and no regulator or PLL error flag is set. A taken table
must not decrease with the P-state, must keep entry 0 (which a PLL in boot
mode may hold), and must keep each regulator's `vf[vlb].fcode` at or above
the high bound of every PLL on it. Software that writes the table is
expected to follow the same rule, because a table that lowers the frequency
of the current voltage would break the property at once.

## Depth and run times

`make formal` runs the proof as k-induction of depth 1 with smtbmc and
bitwuzla, and the cover as a bounded search of depth 60 with smtbmc and
yices. The times below were measured with
`python3 dv/formal/run_formal.py --variant all --jobs 2` on a shared machine
whose load was between 12 and 17, with the guardband levels and `GB_STEP`
free, so expect shorter runs on an idle one.

| Check | Engine | Depth | Result | Wall time | Process time |
|---|---|---|---|---|---|
| `dvfs_freq.sby rail` | smtbmc bitwuzla | k-induction, 1 | pass | 65 s | 57 s |
| `dvfs_freq.sby ivr` | smtbmc bitwuzla | k-induction, 1 | pass | 74 s | 64 s |
| `dvfs_freq_cover.sby rail` | smtbmc yices | cover, 60 | all 9 reached | 9 s | 7 s |
| `dvfs_freq_cover.sby ivr` | smtbmc yices | cover, 60 | all 9 reached | 10 s | 8 s |
| `dvfs_freq.sby rail_nvd2` | smtbmc bitwuzla | k-induction, 1 | pass | 132 s | 117 s |
| `dvfs_freq.sby ivr_fpv2` | smtbmc bitwuzla | k-induction, 1 | pass | 136 s | 123 s |
| `dvfs_freq_cover.sby rail_nvd2` | smtbmc yices | cover, 60 | all 17 reached | 39 s | 35 s |
| `dvfs_freq_cover.sby ivr_fpv2` | smtbmc yices | cover, 60 | all 17 reached | 36 s | 33 s |

Before the guardband, the proof tasks took 26 s, 32 s, 41 s and 39 s in the
same order, the two-by-two shapes in `make formal` with a machine load
between 12 and 21. The boot covers are reached at step 6 in
every shape. Before the boot P-state was freed, yices also proved the
properties with k-induction of depth 1, in 313 s of process time (rail) and
538 s (ivr), ten to thirty times the bitwuzla time, so bitwuzla is the
engine of the proof. On the present wrapper yices has been run only on the
tasks without the error refusal (see below).

With the earlier boot rule, under which a PLL in boot mode requested the
boot P-state without regard to the ceiling, a bounded run of depth 12
(smtbmc bitwuzla, rail shape) fails `a_request_voltage` at step 5, once the
inductive invariants of `lat_dvfs_fdom` and `a_request_ceiling` are taken
out.

## Table writes during a domain error

The register block refuses a `DVFS_VF` write while any domain error flag is
set. To find out whether the property rests on that refusal, the
`rail_noref` and `ivr_noref` tasks set the wrapper's `ERR_REFUSE` parameter
to 0, which drops the error term from the write rule and keeps the rest of
the environment. `make formal` does not run these tasks. You can run one
with `sby -f dvfs_freq.sby rail_noref` in this folder.

| Shape | Engine | Depth | Result | Wall time | Process time |
|---|---|---|---|---|---|
| rail | smtbmc bitwuzla | k-induction, 1 | pass | 31 s | 31 s |
| ivr | smtbmc bitwuzla | k-induction, 1 | pass | 40 s | 39 s |

Before the boot P-state was freed, the same tasks also passed with smtbmc
yices (k-induction, 1) in 479 s (rail) and 196 s (ivr) of process time, and
with abc pdr in the rail shape in 1,618 s. On the present wrapper neither
engine decided either shape in the time it was given.

| Shape | Engine | Depth | Result | Wall time | Solver CPU time |
|---|---|---|---|---|---|
| rail | smtbmc yices | k-induction, 1 | base case passes, induction step undecided | stopped at 2,880 s | at least 838 s |
| ivr | smtbmc yices | k-induction, 1 | base case passes, induction step undecided | stopped at 1,430 s | 1,349 s |
| rail | abc pdr | unbounded | undecided, 136 of 152 properties proved | stopped at 2,880 s | not recorded |
| ivr | abc pdr | unbounded | undecided, 144 of 158 properties proved | stopped at 2,880 s | not recorded |

These runs changed only the engine line of `dvfs_freq.sby` and added a
timeout of 2,880 s. The ivr yices run was stopped before that timeout, after
about seven times the process time of its earlier pass. The runs shared the
machine with synthesis runs at a load between 12 and 21, so each solver had
well under one core.

The cover tasks of the same names show that these runs are not vacuous. In
both shapes a table that changes the frequency codes is taken while an error
flag is set (step 12), and a PLL lock and a regulator acknowledge with a
locked PLL follow after the clear (steps 14 and 15 in the rail shape, both
at step 14 in the ivr shape), all within the cover's depth of 60. All 12
cover points of each task are reached.

The earlier abc pdr runs used a form of the wrapper with the checks written
as clocked assertions and the table order stated for neighbouring entries
only. On the ivr shape that run was also stopped undecided after 2,880 s.

In both shapes the property holds without the refusal. It rests on the rule
that a taken table is safe for the bounds held, which already covers a
domain that keeps bounds from the old table through its error. The proof
does not show what the refusal adds for a table that breaks that rule.

## Mapping check

To show that the two-regulator, two-PLL shapes can fail where the others
cannot, the proof was run on a copy of the sequencer sources in a build
folder with a deliberate test bug. The three places in `lat_dvfs_core` that
take the regulator of PLL `f` as `f/FPV` were changed to `f%NVD` (with
`sed 's#\bf/FPV\b#f%NVD#g'`), and the regulator's own slices of its PLLs
(`d*FPV`) were left as they were. The wrapper and environment were those of
this folder. The bug was never applied to `rtl/`.

| Task | Engine | Check | Result on the copy | Wall time | Process time |
|---|---|---|---|---|---|
| `rail` | smtbmc bitwuzla | k-induction, 1 | pass | 106 s | 30 s |
| `ivr` | smtbmc bitwuzla | k-induction, 1 | pass | 91 s | 33 s |
| `rail_nvd2` | smtbmc bitwuzla | k-induction, 1 | induction step fails, no proof | 5 s | 2 s |
| `rail_nvd2` | smtbmc bitwuzla | bounded, 20 | `a_request_ceiling` and `a_request_voltage` of PLL 2 fail at step 9 | 143 s | 53 s |
| `ivr_fpv2` | smtbmc bitwuzla | k-induction, 1 | induction step fails, no proof | 5 s | 2 s |
| `ivr_fpv2` | smtbmc bitwuzla | bounded, 20 | `a_request_ceiling` and `a_request_voltage` of PLL 2 fail at step 9 | 95 s | 46 s |

The `rail` and `ivr` shapes still prove the property on the copy, because
`f%NVD` equals `f/FPV` there. In the bounded trace of `rail_nvd2`,
regulator 0 acknowledges P-state 1 while regulator 1 stays at P-state 0, and
two steps later PLL 2, which the specification places on regulator 1,
requests `vf[1].fcode`. The induction failures alone would not show a
reachable fault, so the bounded runs were added to find one.
