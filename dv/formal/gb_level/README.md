# Guardband level proof

The proof checks how `lat_guardband` may move each cluster's guardband
level. The wrapper `lat_gb_level_fv` holds the unit and a model of the
section Voltage-guardband adaptation of the interface specification without
the levels: the settings in force, the period down-counter, and each
cluster's count, severe flag, calm count and raised-in-period flag. The
level rules are then stated on the unit's `o_level` against that model, with
history registers of the cycle before.

## Inputs

Every input is free in every cycle: the settings (`gb_cfg_t`, every field),
`i_epoch_start`, the crossings, the tripped state and the severities. Reset
is low in the first cycle and free after it. Boundaries may therefore come in
any cycle, back to back included, and a setting may change in any cycle, so
the proof covers a write in the boundary cycle and in the cycle before it.

The settings in force are those of `i_cfg` at the last boundary, and the
register reset values (`GB_CTRL.ENABLE` 0, `GB_SEVERE` 0, `GB_MIN` and
`GB_MAX` 0) from a reset to the first boundary.

## Properties

The properties hold for every cluster `k` in every cycle after the reset
cycle. "The boundary" is the cycle before, when that cycle was a boundary,
and `S` is `i_cfg` of that cycle, with `lo = min(S.min_level, S.max_level)`.

| Property | Statement |
|---|---|
| Range | `o_level[k]` is at most `GB_MAX` in force and at least `min(GB_MIN, GB_MAX)` in force |
| Boundary | `o_level[k]` differs from the cycle before only in the cycle after a boundary |
| Fall | A lower level equals `S.max_level` (a limit, or the adaptation switched off), or is one below the level before, at a boundary that ends a period, for a cluster with no severe flag, a count below `S.high`, no raise earlier in the period, a count at or below `S.low` and a calm count that reaches `S.calm` with this period |
| Rise | A higher level equals `S.max_level` with a severe flag and `S.enable`, or is one above the level before with a count at or above `S.high`, no severe flag and `S.enable`, or equals `lo` (the minimum), or equals `S.max_level` with `S.enable` low |
| Model | `o_count`, `o_severe`, `o_calm`, `o_period_left`, the raised-in-period flags and the kept enable and severity setting equal the model |
| Domain | Every `o_dom_level[d]` is the highest `o_level` of the clusters of voltage domain `d` |
| Pulses | `o_raise_evt`, `o_lower_evt` and `o_max_evt` are high only in the cycle after a boundary |

A raise requested at `GB_MAX` leaves the level where it is, or takes it down
to `S.max_level` when the level stood above it, which the fall property
allows as a limit move.

The model checks read three internal names of `lat_guardband`
(`raised_r`, `cfg_enable_r` and `cfg_severe_r`), so a rename there stops the
proof at elaboration.

The same rules are concurrent assertions at the end of `lat_guardband`
(`a_level_range`, `a_level_at_boundary`, `a_level_fall`, `a_level_rise`,
`a_dom_level`, `a_pulses_after_boundary`), together with `a_count_step`
(a count moves by at most one between boundaries and holds at 255),
`a_count_off` and `a_period_range`. Every simulation of the unit checks them.
Yosys reads only the immediate assertions of the wrapper, so the proof does
not depend on the concurrent ones.

## Results

The proof is unbounded, by property-directed reachability (`abc pdr`). The
cover file runs a bounded search of depth 24 (smtbmc yices) under the same
assumptions and reaches a severe raise from 0 to 3, a lowering from 2 to 1 at
a `GB_CALM` of 3, a count raise from 1 to 2, and every level at 3 after a
boundary with the adaptation off.

Measured with the command below, one build at a time with two jobs.

| File | Task | Kind | Result | CPU time |
|---|---|---|---|---|
| `gb_level.sby` | `rail` | unbounded (abc pdr) | Pass | 31.8 s |
| `gb_level.sby` | `ivr` | unbounded (abc pdr) | Pass | 31.6 s |
| `gb_level_cover.sby` | `rail` | cover depth 24 (smtbmc yices) | All four reached, in steps 3 to 5 | 3.4 s |
| `gb_level_cover.sby` | `ivr` | cover depth 24 (smtbmc yices) | All four reached, in steps 3 to 5 | 5.3 s |

The two tasks differ only in the domain property, which has 4 domains of
four clusters in the rail build and 64 domains of one cluster in the ivr
build.

## Planted faults

Each copy below was run in a folder of its own and is not part of
`make formal`.

| Copy | Result |
|---|---|
| Lowering rule without the raised-in-period flag | Fails at step 3 on the fall property |
| Level not clamped up to the effective minimum | Fails at step 2 on the range property |

## Running

`make formal VARIANT=rail` or `VARIANT=ivr` runs the proof of its build with
the rest. To run it alone, give the runner a build folder of your own:

```
python3 dv/formal/run_formal.py --variant rail --only gb_level --jobs 2 --build-dir build/gb_level
```

## Limitations

- The model follows the specification rule by rule, so a misreading that the
  RTL shares would pass.
- The proof states which moves are allowed, not that each rule fires. The
  exact level after every boundary is checked in simulation by the unit
  bench (`guardband`), against its own model.
