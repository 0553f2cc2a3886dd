# DVFS frequency ceiling proof

The proof checks the requirement that frequency never exceeds the entry of
the voltage-frequency table for the currently acknowledged voltage. It
instantiates `lat_dvfs_core` itself, so the core's per-domain wiring (the
table and settings fan-out, the regulator-to-PLL links and the port arrays)
is part of what is proved. The wrapper `lat_dvfs_freq_fv` adds only the
register block's write rule for the table, the environment assumptions and
history registers that watch the core's ports.

## Shapes

Each build runs the shape of its own sequencer at small size.

| Task | Build | `NVD` | `FPV` | `PS_MODE` |
|---|---|---|---|---|
| `rail` | rail | 1 | 2 | `PS_MODE_CLUSTER` |
| `ivr` | ivr | 2 | 1 | `PS_MODE_CORE` |

`make formal VARIANT=rail` runs the `rail` task of `dvfs_freq.sby` and
`dvfs_freq_cover.sby`, and `VARIANT=ivr` runs the `ivr` tasks. Note that
neither shape tells a PLL-to-regulator index of `f/FPV` from one of
`f%NVD`, because the two agree whenever one of the counts is 1.

## Properties

The wrapper records, from the core's ports only, whether each regulator is
in normal mode (set by an acknowledged request, cleared by its error flag)
and the code of each PLL's last lock.

| Assertion | Checks |
|---|---|
| `a_locked_fits` | While its regulator is in normal mode, the last locked code of a PLL is at most `vf[o_vidx].fcode` of that regulator |
| `a_request_ceiling` | A PLL request carries a code at most the ceiling `vf[vlb].fcode` of its regulator |
| `a_mode_record`, `a_lock_record` | The port records match the domains' own registers |
| `a_vreq_rise`, `a_pll_req_rise` | Each request port is high exactly while its handshake engine waits for the acknowledge |
| table order | Every pair of held table entries is in order |

The checks are immediate assertions, so k-induction sees each of them in
every step. Together with the invariants under the `FORMAL` define in
`lat_dvfs_vdom` and `lat_dvfs_fdom` they make the properties inductive in one
step. The table order is stated for every pair of entries rather than for
neighbours only, because the solver would otherwise have to chain the order
across the table to compare two indices. With neighbours only, the yices
induction step of the rail task took 449 s of process time instead of 313 s. The concurrent form of the ceiling rule that Verilator
runs is `a_locked_fits` in `lat_dvfs_fdom`.

`a_locked_fits` reads only the core's ports and the table. The other checks
and the table rule below name registers inside the core (`fhb`, `ceiling`,
`vlb_r`, `known_r`, `locked_once_r` and the engines' `state_r`), so renaming
one of them breaks the proof.

## Environment

Targets, acknowledges, error clears, grants, the enable, reset, the epoch
position and table writes are free. The boot P-state is 0, the timeouts are
3 cycles (regulator) and 2 cycles (PLL), and the request gap is 2 cycles.
The voltage codes are fixed at `8*q`.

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
yices. The times below were measured with sby on a shared machine whose load
was between 10 and 20, so expect shorter runs on an idle one.

| Check | Engine | Depth | Result | Wall time | Process time |
|---|---|---|---|---|---|
| `dvfs_freq.sby rail` | smtbmc bitwuzla | k-induction, 1 | pass | 37 s | 32 s |
| `dvfs_freq.sby ivr` | smtbmc bitwuzla | k-induction, 1 | pass | 24 s | 20 s |
| `dvfs_freq.sby rail` | smtbmc yices | k-induction, 1 | pass | 391 s | 313 s |
| `dvfs_freq.sby ivr` | smtbmc yices | k-induction, 1 | pass | 891 s | 538 s |
| `dvfs_freq_cover.sby rail` | smtbmc yices | cover, 60 | all 5 reached | 8 s | 4 s |
| `dvfs_freq_cover.sby ivr` | smtbmc yices | cover, 60 | all 5 reached | 16 s | 9 s |

Yices proves the same properties but takes ten to thirty times as much
process time, so bitwuzla is the engine of the proof.

## Table writes during a domain error

The register block refuses a `DVFS_VF` write while any domain error flag is
set. To find out whether the property rests on that refusal, the
`rail_noref` and `ivr_noref` tasks set the wrapper's `ERR_REFUSE` parameter
to 0, which drops the error term from the write rule and keeps the rest of
the environment. `make formal` does not run these tasks. You can run one
with `sby -f dvfs_freq.sby rail_noref` in this folder.

| Shape | Engine | Depth | Result | Wall time | Process time |
|---|---|---|---|---|---|
| rail | smtbmc bitwuzla | k-induction, 1 | pass | 46 s | 30 s |
| rail | smtbmc yices | k-induction, 1 | pass | 792 s | 479 s |
| rail | abc pdr | unbounded | pass | 2,778 s | 1,618 s |
| ivr | smtbmc bitwuzla | k-induction, 1 | pass | 36 s | 32 s |
| ivr | smtbmc yices | k-induction, 1 | pass | 213 s | 196 s |

The cover tasks of the same names show that these runs are not vacuous. In
both shapes a table that changes the frequency codes is taken while an error
flag is set (step 12), and a PLL lock and a regulator acknowledge with a
locked PLL follow after the clear (steps 14 and 15), all within the cover's
depth of 60.

The abc pdr run used an earlier form of the wrapper on the same core and the
same environment, with the checks written as clocked assertions and the
table order stated for neighbouring entries only. On the ivr shape abc pdr
was stopped undecided after its limit of 2,880 s, with 144 of its outputs
proved, so it gives no result there.

In both shapes the property holds without the refusal. It rests on the rule
that a taken table is safe for the bounds held, which already covers a
domain that keeps bounds from the old table through its error. The proof
does not show what the refusal adds for a table that breaks that rule.
