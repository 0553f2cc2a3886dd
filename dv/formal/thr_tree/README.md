# Throttle tree proof

The proof runs the throttle distribution tree (`lat_thr_tree`) with its
arbiter at the size of each build, `NREQ` 16 in the rail task and 64 in the
ivr task. The wrapper `fv_thr_tree` leaves the requests, commands, throttle
levels, epoch strobe and reset free.

## Properties

| Property | Statement |
|---|---|
| P-state lane | A command granted in cycle `t` reaches every addressed port with its code at `t+3`, and no other port |
| Throttle and epoch lanes | The throttle level and the epoch strobe reach every port three cycles after they enter |
| Arbiter | The grant is exactly the round-robin choice of the interface specification |
| Fairness | A held request waits fewer than `NREQ` cycles |

The proof is unbounded, by k-induction of depth 6 (smtbmc yices). Two
invariants that tie the arbiter's pointer to the wait count of the watched
request make it inductive.

In simulation `lat_thr_tree` also asserts that the grant is one-hot or zero
and only goes to a requester, that a request held without a grant keeps its
command, that the update bits of each port follow its stage 3 registers, and
that every port lands a command exactly three cycles after its grant.

## Running

`make formal VARIANT=rail` or `VARIANT=ivr` runs the task of the build in
`thr_tree.sby`. To run it alone, give the runner a build folder of your own:

```
python3 dv/formal/run_formal.py --variant all --only thr_tree --jobs 1 --build-dir build/thr_tree
```
