# Telemetry slot proof

The proof drives the telemetry collection tree (`lat_tlm_tree`) with a full
1,024-cycle epoch counter that is reset with it, and lets reset rise and fall
at any time. The wrapper `fv_tlm_slot` watches one slot, chosen freely in the
first cycle, so the proof holds for every slot.

## Properties

| Property | Statement |
|---|---|
| Exactly once | The watched slot is delivered exactly once in every epoch (counted at epoch cycle 1023), with the absent flag and data formed in its slot cycle |
| Order | Beats leave the root in strictly increasing slot order |
| Errors | `o_missing` and `o_oos` of every core follow the rules of the interface specification |

The proof is unbounded, by k-induction of depth 4 (smtbmc yices). Invariants
that give the slot tag and the one live node at every register level as a
function of the epoch cycle make it inductive.

In simulation `lat_tlm_tree` asserts the same schedule in another form: a
root beat appears only at epoch cycles 22 to 277, with the slot equal to the
epoch cycle minus 22, and every slot cycle is followed by a root beat six
cycles later. It also asserts that the epoch cycle input counts up by one
every cycle after reset.

## Running

`make formal VARIANT=rail` or `VARIANT=ivr` runs the task of the build in
`tlm_slot.sby`. To run it alone, give the runner a build folder of your own:

```
python3 dv/formal/run_formal.py --variant all --only tlm_slot --jobs 1 --build-dir build/tlm_slot
```
