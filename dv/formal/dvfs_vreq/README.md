# DVFS request bound proof

The proof runs one handshake engine (`lat_dvfs_hs`, as one regulator port)
on its own. The acknowledge, start, error clear and reset are free in every
cycle. The timeout and the gap are each any constant from 0 to 5, so
`T = max(timeout, 1)` and `G = max(req_gap, 1)` do not change during a run.
The code is a free input as well, so a regulator code that carries a
guardband level is covered without a change.

## Properties

| Property | Statement |
|---|---|
| Request | A request is acknowledged or withdrawn within `T` cycles of rising |
| Handshake | A started handshake is back in Idle or Error within `6T + G` cycles |
| Busy | No busy stretch lasts more than `6T + 2G` cycles |
| Rise | A request never rises after a high acknowledge |

The proof is unbounded, by property-directed reachability (`abc pdr`). The
cover file runs a bounded search of depth 40 (smtbmc yices) and reaches an
acknowledged handshake and an error at exactly the `6T + G` bound, which
shows that the assumptions leave the behaviour alive.

In simulation the DVFS modules assert that a request stays high until it is
acknowledged or times out, that it is withdrawn by its timeout, that the code
is stable while requested and changes only at a start, across a reset as
well, that a request rises only after a low acknowledge, that every timed
phase and the gap end on time, that a start happens only in Idle, that every
PLL start and every requested PLL code is at most its ceiling, and so is a
held PLL code from the engine's first start after reset, that a boot start goes below the boot P-state only to P-state 0 and
only when the boot P-state does not fit, that a locked frequency fits a
regulator in normal mode, that the voltage low bound never exceeds the
acknowledged or requested index, that `o_vidx` changes at most once an
epoch, and that every P-state request holds its command until granted.

## Running

`make formal` runs `dvfs_vreq.sby` and `dvfs_vreq_cover.sby`. The proof does
not depend on the build, so `VARIANT=all` runs it once. To run it alone,
give the runner a build folder of your own:

```
python3 dv/formal/run_formal.py --variant rail --only dvfs_vreq --jobs 1 --build-dir build/dvfs_vreq
```
