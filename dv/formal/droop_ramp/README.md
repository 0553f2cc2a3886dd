# Release ramp proof

The proof checks the release ramp of the droop response sequencer
(`lat_droop_seq`) on its own. The wrapper `lat_droop_ramp_fv` leaves every
input of the sequencer free, except that `release_dwell` is limited to 0 to
4 to keep the state space small. The dwell may change in any cycle. The
early warning flags (`i_warn`) and every warning setting, `WARN_LEVEL` and
`WARN_SCOPE` included, are free in every cycle as well.

## Properties

The properties hold for every group and every cycle whose preceding clock
edge was out of reset.

| Property | Statement |
|---|---|
| One step | `o_level` falls by at most one in a cycle |
| Dwell | `o_level` falls only after it has held its value for at least `D` cycles, with `D` in force in the cycle before the fall |
| Sources | `o_level` rises only in the cycle after a cycle with an in-scope crossing, a current trip of its rail, an in-scope tripped cluster whose severity is above the level, or a warning floor above the level |
| Floor | `o_level` is never below the warning floor of the cycle before, which is `level` when a flag in warning scope is high and 0 otherwise, with the scope and level of that cycle |
| Release | In a release cycle (level above the floor, no source that may raise it and no hold), `o_level` steps down in the next cycle exactly when this is the `D`-th release cycle in a row at the level, and holds otherwise, with `D` in force in that cycle. A hold is a current hold of the rail or an in-scope tripped cluster |

The release property counts release cycles only, so a warning flag whose
floor lies below the level leaves the count running, and a warning never
restarts the dwell of a channel above its floor.

The proof is unbounded, by property-directed reachability (`abc pdr`). The
cover file runs a bounded search of depth 40 (smtbmc yices) under the same
assumptions. It reaches a step from level 1 to 0 at a dwell of 4, a step
from 3 down to an active floor of 2 at a dwell of 4, and a raise of group 2
alone from 0 to a floor of 7, which shows that the assumptions leave the
ramp and the floor alive.

The same properties are written as concurrent assertions in
`lat_droop_seq`, so every simulation checks them too. There the module also
bounds each rise by the largest of the severities, the current-trip level
and the floor, which the proof does not cover, and checks that a release
cycle above the floor either advances the dwell counter by one or steps
down, which the release property states at the ports.

## Results

Measured with the command below, rail build folder, one job.

| File | Kind | Result | CPU time |
|---|---|---|---|
| `droop_ramp.sby` | unbounded (abc pdr) | Pass | 3.6 s |
| `droop_ramp_cover.sby` | cover depth 40 (smtbmc yices) | All three reached, in steps 6, 6 and 2 | 1.3 s |

With the floor left out of the hold row of the channel update (a channel at
the floor released as if no flag were high), the proof fails on the floor
property. With the dwell count of a group cleared in every cycle that a
warning flag is in its scope, it fails on the release property.

## Running

`make formal` runs `droop_ramp.sby` and `droop_ramp_cover.sby`. The proof
does not depend on the build, so `VARIANT=all` runs it once. To run it
alone, give the runner a build folder of your own:

```
python3 dv/formal/run_formal.py --variant rail --only droop_ramp --jobs 1 --build-dir build/droop_ramp
```
