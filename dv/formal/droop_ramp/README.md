# Release ramp proof

The proof checks the release ramp of the droop response sequencer
(`lat_droop_seq`) on its own. The wrapper `lat_droop_ramp_fv` leaves every
input of the sequencer free, except that `release_dwell` is limited to 0 to
4 to keep the state space small. The dwell may change in any cycle.

## Properties

The properties hold for every group and every cycle whose preceding clock
edge was out of reset.

| Property | Statement |
|---|---|
| One step | `o_level` falls by at most one in a cycle |
| Dwell | `o_level` falls only after it has held its value for at least `D` cycles, with `D` in force in the cycle before the fall |
| Sources | `o_level` rises only in the cycle after a cycle with an in-scope crossing, a current trip of its rail, or an in-scope tripped cluster whose severity is above the level |

The proof is unbounded, by property-directed reachability (`abc pdr`). The
cover file runs a bounded search of depth 40 (smtbmc yices) under the same
assumptions and reaches a step from level 1 to 0 at a dwell of 4, which
shows that the assumptions do not block the ramp.

The same properties, and a bound on how far the level rises, are written as
concurrent assertions in `lat_droop_seq`, so every simulation checks them
too.

## Running

`make formal` runs `droop_ramp.sby` and `droop_ramp_cover.sby`. The proof
does not depend on the build, so `VARIANT=all` runs it once. To run it
alone, give the runner a build folder of your own:

```
python3 dv/formal/run_formal.py --variant rail --only droop_ramp --jobs 1 --build-dir build/droop_ramp
```
