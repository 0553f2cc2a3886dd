# Event log write equivalence

The droop event log (`rtl/lat_evt_log.sv`) writes an entry when an accepted
crossing's rank equals the entry's distance from the tail. Commit 898a397
rewrote that write. The timestamp is now loaded under one enable per entry,
and cluster and code are picked by an AND-OR select over a one-hot match
vector. The proof in this folder shows that the rewritten log behaves like the
log before the rewrite. A later change moved the drop-count clear behind the
saturating adder, where it selects the drops of the cycle instead of zeroing
the adder input. The miter compares the drop count, so the same proof covers
that change, and the old side stays the log before the write rewrite.

| Side | Source | Module in the miter |
|---|---|---|
| Old | `rtl/lat_evt_log.sv` at `898a397^`, extracted from git into the build folder at run time | `lat_evt_log_old` |
| New | `rtl/lat_evt_log.sv` in the working tree, or the file given with `--new` | `lat_evt_log` |

Both sides are read with the current packages. The only package change since
`898a397^` is `CAP_READY_CYCLE`, which the log does not read. The log's sizes
(16 clusters, 32 entries, a 16-bit drop count) are the same in the rail and
ivr builds, so one run covers both.

## Running the proof

```
make equiv
python3 dv/formal/evt_log_equiv/run_equiv.py [--build-dir DIR] [--old-rev REV] [--new FILE]
                                             [--tasks prove bmc eqy] [--timeout S]
```

The script renames the module of the old file to `lat_evt_log_old`, fills in
`evt_log_miter.sby.in` and `evt_log_equiv.eqy.in`, and runs the tasks one
after the other. `make equiv` runs the `prove` task only. Run alone, the
script runs `prove` and `bmc`, and `eqy` runs only when you name it. The `eqy` task is a slower
cross-check under a stronger assumption. The script prints each task's
verdict with its wall-clock and CPU time, and ends with
`equiv: N of M tasks passed`. The exit status is
non-zero unless every task passes, so a missing tool, a failed extraction, a
time-out or an undecided induction fails `make equiv`. The old log is read
from git, so a clone without the history back to `898a397^` fails as well.

| Option | Meaning |
|---|---|
| `--build-dir` | Work folder (default `build/evt_log_equiv`) |
| `--old-rev` | Revision of the log before the rewrite (default `898a397^`) |
| `--new` | Log file to compare with it (default `rtl/lat_evt_log.sv`) |
| `--tasks` | Tasks to run, from `prove`, `bmc` and `eqy` (default `prove bmc`) |
| `--timeout` | Wall-clock limit of one task in seconds (default 3600) |

## Method

`lat_evt_log_miter.sv` instantiates both logs with the same inputs. The
`prove` task runs k-induction at depth 1 with bitwuzla, which is unbounded.
The `bmc` task checks the same properties for 8 cycles from reset. It adds
no strength to the proof, so `make equiv` and CI leave it out. You can run
it when `prove` fails, because it gives a trace that starts from reset when
a copy differs, where a failed induction step may start from an unreachable
state.

The miter makes two assumptions:

* `i_rst_n` is low in the first cycle and free afterwards.
* `i_pop` is asserted only while an entry is held (`o_fill` non-zero). The
  register block keeps this rule (`o_evt_pop` needs `evt_held`), and the
  log's own `a_pop_not_empty` states it.

Nothing is assumed about the entries at power-up. `entry_r` has no reset, and
the solver picks its start contents freely and separately for each log. The
entries are compared only while they are part of the ring between head and
tail, which they join only through a write after reset.

From the cycle after the first reset on, these properties are checked:

| Property | Kind |
|---|---|
| `o_fill`, `o_dropped` and `o_overflow` are equal | Output |
| `o_head` is equal while `o_fill` is non-zero | Output |
| `cross_r`, `code_r`, `time_r`, `head_r`, `tail_r`, `fill_r` and `drop_count_r` are equal | Strengthening |
| `fill_r` is at most 32, and `tail_r - head_r` equals `fill_r` modulo 32 | Strengthening |
| Every entry whose distance from `head_r` is below `fill_r` is equal | Strengthening |

The strengthening properties make the output properties inductive at depth
1. Note that `o_head` of an empty log reads an entry outside the ring, which
may hold a different power-up value in each log. The register block returns 0
for the log word while the log is empty and takes the head stamp only on a
pop, so that value is never seen. When both logs are taken to power up with
the same contents, as the M35 mutant proof does, `o_head` is equal in every
cycle as well.

The miter reads the internal registers of both logs by hierarchical
reference, so a rename of any register listed above breaks the proof. The
log's own assertions are not read, because both logs are read with
`SYNTHESIS` defined.

## Cross-check with eqy

The `eqy` task compares the two logs with eqy, one partition per matched
register. The `rank`, `accept`, `total` and `free` nets are left unmatched,
because a cut at the rank lets two accepted crossings take the same rank, and
there the old write keeps the higher cluster while the new select merges both.
With that cut, one step of SAT induction (`use sat`) fails on the entry
partition. With the nets unmatched, the SAT strategy had not finished the
entry partition after 14 minutes and was stopped, so each of the 51
partitions is proved by k-induction at depth 1 with bitwuzla instead. The
entries stay matched by name, so this task assumes that both logs power up
with the same entry contents, as the M35 mutant proof does.

## Results

| Task | Result | Wall-clock time | CPU time |
|---|---|---|---|
| `prove`, k-induction depth 1 (bitwuzla) | PASS | 97.7 s | 85.0 s |
| `bmc`, depth 8 (bitwuzla) | PASS | 281.9 s | 236.0 s |
| `eqy`, 51 partitions | PASS | 295.5 s | 257.6 s |

These results are for the log with the clear behind the adder. The `prove`
and `bmc` times were measured in one run of both tasks, which took about
380 s in all, and the `eqy` time with `run_equiv.py --tasks eqy`. The
machine was shared with layout runs and other jobs (load 17 to 21 on 8
cores). A
k-induction run at depth 2 with yices had not finished its induction step
after 10 minutes and was stopped, which is why the task uses bitwuzla at
depth 1. An abc pdr run on the same miter was undecided when its 1,500 s
limit stopped it, in frame 3 with 9 of about 470 properties proved.

## Failing copy

To show that the miter can fail, line 109 of a copy of the current log was
changed so that each crossing is matched with the rank of its neighbour
cluster (`rank[k ^ 1]` in place of `rank[k]`). When clusters 0 and 1 cross
together, this swaps their entries. You can repeat the check as follows:

```
mkdir -p build/evt_log_swap
sed "s/(ptr_t'(rank\[k\]) == distance)/(ptr_t'(rank[k ^ 1]) == distance)/" \
    rtl/lat_evt_log.sv > build/evt_log_swap/lat_evt_log.sv
python3 dv/formal/evt_log_equiv/run_equiv.py --new build/evt_log_swap/lat_evt_log.sv \
    --build-dir build/evt_log_swap/work --tasks prove bmc eqy
```

| Task | Result | Wall-clock time | CPU time |
|---|---|---|---|
| `prove` | UNKNOWN, the induction step fails | 10.5 s | 9.7 s |
| `bmc` | FAIL, entry compare in step 3 | 12.5 s | 12.0 s |
| `eqy` | FAIL, entry partition (`entry_r`) | 104.1 s | 92.1 s |

Step 3 is the first step in which a crossing can reach an entry, because the
input stage and the entry flops each add a cycle after the reset in step 0.
With the strengthening properties removed from a copy of the miter, the same
task fails in step 3 on the `o_head` compare, so the difference is seen at
the outputs as well. The changed copy is not kept in the repository.

A second copy checks that the proof sees the drop count. In it a clear loads
zero instead of the drops of its cycle, so drops in the cycle of a clear are
lost:

```
mkdir -p build/evt_log_clear
sed "s/i_drop_clear ? drop_t'(dropped)/i_drop_clear ? drop_t'(0)/" \
    rtl/lat_evt_log.sv > build/evt_log_clear/lat_evt_log.sv
python3 dv/formal/evt_log_equiv/run_equiv.py --new build/evt_log_clear/lat_evt_log.sv \
    --build-dir build/evt_log_clear/work --tasks prove bmc
```

| Task | Result | Wall-clock time | CPU time |
|---|---|---|---|
| `prove` | UNKNOWN, the induction step fails | 20.0 s | 11.2 s |
| `bmc` | FAIL, `o_dropped` compare in step 5 | 105.5 s | 68.9 s |

Step 5 is the first step in which the count can differ. The crossings of
steps 1 and 2 fill the 32 entries, and those of step 3 are dropped when they
reach the log in step 4, the cycle of the clear.
