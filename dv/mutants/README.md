# Latina-PMC mutants

A mutant is a deliberate test bug: one line of the shipped RTL changed in a
copy under `build/mutants/`, never in `rtl/` itself. Each mutant names the
test that must catch it, and the test must fail against the changed copy.
The mutants are listed in `mutants.tsv`. The first 30 rows were drawn half
in control logic and half in data paths, and later rows were added for new
logic (M32 to M35 in the droop event log, M36 to M39 in the register lock
bits, which have only control lines). M76 to M85 cover the estimator and
allocator register tables, five control and five data lines drawn from the
shared table module (`lat_regs_table.sv`) and the five sub-blocks that
instance it (`lat_regs_est_weight.sv`, `lat_regs_est_leak.sv`,
`lat_regs_alloc_domain.sv`, `lat_regs_alloc_bound.sv` and
`lat_regs_alloc_price.sv`). They belong to the `regs` unit and run on
`regs:regmap`, except M83, which runs on `regs:read_hold`. These rows all
run in the rail build. M86 to M89 are the rows of the telemetry tree
(`lat_tlm_tree.sv`), two control and two data lines drawn with `--files
lat_tlm_tree.sv`. They run on `tlm_tree:random` in the rail build, the test
that the draw names for that file.

M94 to M101 were drawn for the early droop warning, half in control and
half in data lines: four from the warning unit (`lat_droop_warn.sv`, run on
`droop_warn:all`), two from the sequencer's floor lines (`lat_droop_seq.sv`
with `--match "warn|floor"`, run on `droop:all`) and two from the warning
register sub-block (`lat_regs_warn.sv`, run on `regs:warn_counters`). M101
turns the counter index `i_addr - 0x40` into `i_addr + 0x40`, which is the
same 6-bit index because 0x40 is a multiple of 64, and the default eqy setup
proves it equivalent.

M90 to M93 were written by hand rather than drawn, each for a check that no
drawn row showed to be needed, and the `# Highest id issued:` line was
raised to M93 with them. Their operators follow the draw's list where one
applies (`le-to-lt`, `sub-to-add`). `widen-enable` replaces an enable with a
wider one, and `const-minus-one` takes one from a constant.

M90 loads every stage 1 node of the telemetry tree during the slot window
instead of only the node of the slot's cluster. The other nodes then hold
the gating and data of their own cores with the live bit clear, but the
stage 2 and root selects never pick them, so the root beat and the error
pulses are unchanged. In each of the five tree tests only the bench's
register-level checks catch it, with mismatches in the two stage 1 and the
two stage 2 registers. The bench prints its errors at the ports apart from
those of each register level, and against M90 it reports none at the ports.

M91 hands the lowered P-states, the rail costs and the total to the rail
walks at the decision of the fifteenth lowering round instead of one round
later, so it takes them from before that round's lowering. This changes a
run only when the run lowers in the fifteenth round and then has a
remainder to promote. The total it hands over then still exceeds the
budget, and nothing is promoted. Every allocator test of the rail build
passes it except `rail_lowering` (its run planned for 15 rounds) and
`reset_phases` (its runs that lower in every round and then promote). The
`reset_phases` runs that lower in every round and promote nothing pass it,
because their targets are the lowered P-states either way.

M92 and M93 are in the candidate and increment pricing of the ivr
quantization. M92 refuses a candidate whose raised price equals its
ceiling. Of the ivr allocator tests only `edge` puts a raised price on a
ceiling, so only it catches M92. M93 adds the two prices whose difference
is the increment, and `random` catches it.

M112 was written by hand when the ivr front began to time the check phase
with its own window counter (`window_r`). It clears the counter at
`WINDOW_LAST + 1'b1` instead of `WINDOW_LAST`, so the window ends a cycle
late and the local check flag stays set for one cycle after the check phase
of the publish stage. The check beats are spent by then, and that cycle prices
nothing. The assertion `a_check_follows_publish`, which compares the local
flag with the publish stage's `o_check`, stops `random` in its first run.

Of the first 30 rows, 12 are left. M07 and M16 left the table because they
did not build, and M31 was added as a control row in place of M07. M06, M09,
M15, M18, M19, M23 and M30 left because their lines of `lat_regs_tables.sv`
went with the split of the register tables into the five sub-blocks, and the
runner reported each of them as `NO-APPLY`. M46 to M55, the rows of those
five sub-blocks, left in turn when every table moved into
`lat_regs_table.sv`, because their lines went with the move, and the proof
of M55 left with them. The allocator rows that left with its rebuild are
described below. The table now holds 70 rows, 64 of the rail build and 6 of
the ivr build. The `regs` unit has 19 of them (M24, M36 to M39, M76 to M85,
M100, M101, M104 and M105), the `alloc` unit 19 (M60, M62 to M68, M71 to
M75, M91 to M93, M109, M110 and M112) and the `tlm_tree` unit 5 (M86 to M90).
M102 to M111 are rows of the guardband adaptation and of the units it
changed: `lat_guardband.sv` (M102, M103 and M111), `lat_regs_gb.sv` (M104
and M105), `lat_dvfs_vdom.sv` (M106 and M107), `lat_estimator.sv` (M108),
`lat_alloc_rail.sv` (M109) and `lat_alloc_ptab.sv` (M110).

M17, M20 and M27 moved to new lines of `lat_estimator.sv`, with their text
unchanged, when comments were added above the estimator's data flops. They
then moved with the leakage path to `lat_est_leak.sv`, where the leakage
table and scale are the ports `i_leak` and `i_leak_scale` instead of fields
of `i_cfg`, and
M36 moved one line down in `lat_regs_direct.sv` with the VF lock.

M34 follows its statement through the rewrite of the event log's entry
write, so the index-plus-one change it made to `code_r[k]` in `entry_nxt[e] =
'{stamp: time_r, cluster: cluster_t'(k), code: code_r[k]};` is now made to
`code_r[k]` in the code select (`match_code`).

M38 follows its statement through the registered read and refusal of the
register block. The lock check moved to the setup phase, so M38 now makes
its bitand-to-bitor change to `decode.lock & lock` in the setup-phase
refusal. The other rows of the register files only moved to their new line
numbers. M24 and M38 moved again, with their text unchanged, when the
guardband page was decoded in `lat_regs.sv`.

M83 resets the held shadow read of every table (`base_r` in
`lat_regs_table`) to ones. The held read is the write base of the access
phase, but the register block accepts a write only after a setup phase,
which reloads it, so no APB transfer can show the reset value and
`regs:regmap` passes. The `read_hold` test reads the held reads at the ports
of `lat_regs_tables` by hierarchical name after every reset and catches M83
in the first cycle out of reset. An eqy proof over `lat_regs` was tried
first and stopped, because its partition step had not finished after eight
minutes on the roughly 28,000 fragments of the flattened block.

The allocator rows were drawn again after the allocator was rebuilt as a
laned datapath. The sixteen rows of the old allocator (M01, M04, M08, M10,
M11, M21, M26, M28, M29, M31 and M40 to M45) left the table, because their
lines went with the rebuild and the runner reports each of them as
`NO-APPLY`. Their proofs (M26, M44 and M45) left with them, and so did the
waiver of M29. Nine of the old texts, such as the counter increments, still
occur on other lines of the new files. The rows were not moved to those
lines. M60 to M75 replace them, eight control and eight data rows spread
over the six allocator files. M60 and M62 (and M61 until it left) are in `lat_alloc_ivr.sv` and run
in the ivr build, and M63 to M65 are in `lat_alloc_rail.sv`. The rows of
the shared files run in the rail build, except M67. M67 changes the weight
row register of `lat_alloc_level`, which exists only when the search reads
more than one row a pass, so only the ivr build (64 domains on 16 lanes)
compiles it. The promotion rows (M71 to M73) run on the promotion bench.
Assertions at the end of the changed module catch M60, M66, M71, M72 and
M74, and the output compares of the benches catch the others that are
simulated. M60 to M68, M74 and M75 moved to new lines, with their text
unchanged, when the schedule checks of the two tops went to the publish and
the level search, because the specified cycles of those checks were added
as parameters above the rows. M61, M69 and M70 left the table when the
allocator began to price at guardband levels, because the ivr quantization
now ends on its level passes and the price table keeps its rows in a ring
that the fronts scale to their core counts, so their lines are gone. The
rows still in the two tops moved to new lines with their text unchanged.
M60, M62, M92 and M93 moved again, with their text unchanged, when the ivr
pricing lanes took the candidate flags and increments from the
quantization row alone.
M68 is proved equivalent with the default setup (1,449 partitions, which
took about 1,000 CPU seconds when the default ran smtbmc on each of them
and now take about 90 with SAT induction first). M75
(the reset value of the promoted targets in `lat_alloc_publish`) survives
its test and is waived, the second waiver of the table beside M20. The
targets are written when the promotion ends, before the check pricing or
the publish reads them, so no test can see the reset value. eqy's induction
starts the changed design from any state, in which the check phase can meet
that value, so the setups tried (the phase register matched, or kept in the
proof's partition) did not prove it, and no proof file is kept for it. `.ci/run` runs
every row of both builds.

## Running the mutants

```
make mutants VARIANT=rail [UNITS="droop dvfs"] [SKIP="ID ..."] [JOBS=2]
python3 dv/mutants/run_mutants.py [--variant rail|ivr|all] [--units "UNIT ..."] [--jobs N]
                                  [--filter REGEX] [--skip "ID ..."] [--build-jobs N]
                                  [--timeout S] [--keep] [--table FILE]
```

`make mutants` calls `run_mutants.py` with the rows of that build, and of
the units in `UNITS` when it is given, leaving out the rows in `SKIP`. For every row the runner copies `rtl/` to `build/mutants/<id>/rtl`, checks that the
line still holds the old text, replaces it with the new text and writes a
design file list of the copy (`files_<variant>.f`). It then runs only the
row's test through `dv/run_tests.py`, with the runner's root moved to the
copy, so a unit bench and its `-y rtl` search both read the changed files.
A top-level test also gets `--rtl-filelist` with the file list of the copy.
Each mutant runs with `--jobs 1` inside. The runner itself runs four mutants
at once unless `--jobs` says otherwise, and `make mutants` passes `JOBS`,
which defaults to the number of cores. The rows proved with eqy start first,
because they take the longest, then the baselines and the simulated rows.
`make mutants VARIANT=all` runs the rows of both builds in one pool, as
`.ci/run` does.

Before the test runs, slang reads the whole build of the copy. A mutant that
is not legal SystemVerilog (a reversed part-select, for example) is reported
as `NO-BUILD`, because Verilator builds some of those with a warning only.

Every test named in the table is first run once on an unchanged copy. A
mutant only counts as killed when that baseline passes, so a broken copy or
a failing test can never pass for a kill.

| Option | Meaning |
|---|---|
| `--variant` | Rows of this build only (default all rows) |
| `--units` | Rows of these units only, separated by spaces or commas (a name that no row uses is an error) |
| `--jobs` | Mutants run at once (default 4) |
| `--build-jobs` | Verilator build threads and eqy jobs per mutant (default 1) |
| `--filter` | Regular expression on the mutant id |
| `--skip` | Mutant ids to leave out. Each is listed as `LEFT-OUT` and counted as left out in the last line. It does not fail the run, but it keeps its unit off the list of units whose rows all pass |
| `--timeout` | Wall-clock limit of one mutant, build included (default 2400 s) |
| `--keep` | Keep the Verilator object folders, which are otherwise removed |
| `--table` | Another table in the same format, for a trial run |

The runner prints one line per mutant with its verdict, its wall-clock time
and its CPU time. The CPU time is read with `wait4` from every process the
row started (slang, the test runner with its Verilator build and simulation,
or eqy), so it stays correct when rows run side by side. It then prints one
line per unit with the CPU time of its rows and baselines and `PASS` when
every row of the unit was killed, proved equivalent or waived, the list of
those units and the total CPU and wall-clock time. The last line counts the
rows of each verdict, for example
`mutants: 1 killed, 1 equivalent, 0 waived, 0 survived, 0 error`. The first
five counts are always printed, and any other verdict and the rows left out
are added when they occur. The exit status is non-zero when a row ends with a
verdict that fails the run (see the table below), so a run restricted with
`--units` passes when the selected units are clean even while another unit
still has a survivor. A run that stops before any row is run, because the
table cannot be read, `--units` or `--skip` names something unknown or no row
is selected, ends with `1 error` and a non-zero exit status.

| Verdict | Meaning | Fails the run |
|---|---|---|
| `KILLED` | The test failed (a check, an assertion or the bench's cycle watchdog) | no |
| `EQUIVALENT` | eqy finished and proved every partition equivalent | no |
| `SURVIVED` | The test passed with the mutant | yes |
| `WAIVED` | The test passed, and the row gives a waiver reason | no |
| `NOT-EQUIVALENT` | A row marked `equivalent` in which eqy finds a partition that differs | yes |
| `UNDECIDED` | eqy ended without proving every partition, for example an unknown induction result | yes |
| `NO-BUILD` | slang rejects the copy, or the bench did not build with the mutant | yes |
| `TIMEOUT` | The test, the build or the proof hit its wall-clock limit | yes |
| `NO-APPLY` | The line no longer holds the old text | yes |
| `ERROR` | No verdict could be read, or the test also fails without the mutant | yes |

A build error and a wall-clock time-out are never kills. A `NO-BUILD` or
`NO-APPLY` row must leave the table. A survivor needs a new test that kills
it, or a proof with eqy or mcy that it is equivalent to the shipped line. At
most two rows can be waived, each with its reason in the `waiver` column.

A row whose `waiver` column holds exactly `equivalent` is not simulated.
The runner writes an eqy script in `build/mutants/<id>/eqy/` and runs eqy on
the shipped build (gold) and the changed copy (gate). Only an eqy run that
ends with every partition proved gives `EQUIVALENT`. Such a row is not a
waiver.

By default the script reads both builds with `read_slang -DSYNTHESIS`, takes
the module of the changed file as the top on both sides, and proves each
partition by induction of depth 2. The `sat` strategy (yosys `sat
-tempinduct`, one yosys process per partition) runs first, and the `sby`
strategy (smtbmc with bitwuzla, a whole sby run per partition) takes the
partitions that it leaves undecided. Both are unbounded proofs. A partition
that `sat` finds different is not tried again, and it fails the row. The
runner reads the verdict of each partition from eqy's closing summary, so a
partition that `sat` leaves undecided and `sby` proves counts as proved. eqy
matches registers by name and cuts the design at every match, so this default
cannot prove a changed reset value or a change that only the surrounding
logic hides.

Such a row gets its own eqy setup in `proofs/<id>.eqy`, which the runner uses
instead. In it `@GOLD_LIST@` and `@GATE_LIST@` stand for the file lists of
the two builds and `@PROOFS@` for the `proofs/` folder, which also holds any
wrapper the proof reads.

| Row | Setup | Why the default cannot prove it |
|---|---|---|
| M02 | `lat_droop_pair` (front end and sequencer as the top level connects them), flattened, both sides started from the state after one reset cycle with `sim -w`, the sequencer and the front-end `cross` and `tripped` registers left unmatched, SAT induction of depth 4 and PDR (`abc pdr`) on the partitions it leaves undecided | The scope register is read in the first cycle after reset, and the sequencer alone is not equivalent. The front end holds its cross and trip outputs low in that cycle, which only a proof that contains both modules can use |
| M35 | `lat_evt_log` alone, both sides started from the state after one reset cycle with `sim -w`, `time_r`, `cross_r`, `accept` and the match vectors (`match*`) left unmatched, the entries (`entry_r`) matched by name, SAT induction of depth 4 and PDR (`abc pdr`) on the partitions it leaves undecided | The timestamp register reaches an entry only through an accepted crossing, and `cross_r` is clear after reset. The default cuts the design at `cross_r`, `accept` and `match`, so it cannot use that. The entries have no reset and are matched so that both sides start with the same contents, which holds because they are the same flops and the mutant does not change how they are written |

Logs are kept in `build/mutants/<id>/`: `run.log` holds the runner output,
and `build/` holds the build and simulation logs of the test. The baselines
use folders named `base_<variant>_<unit>_<test>`.

## The table

`mutants.tsv` is a tab-separated file. Lines that begin with `#` are the
header, and the first other line names the columns.

| Column | Contents |
|---|---|
| `id` | Mutant id (`M01` onward) |
| `unit` | Unit of the file |
| `file` | RTL file, from the repository root |
| `line` | Line number in the shipped file |
| `class` | `control` (state machines, enables, handshakes, counters, compares that steer control) or `data` (arithmetic and data paths) |
| `operator` | Operator that made the change |
| `old` | Text of the line without its indentation |
| `new` | Text of the changed line without its indentation |
| `test` | Test that must catch it, `<unit>:<test>` for a unit bench or a top-level test name |
| `variant` | Build the test runs in |
| `waiver` | `equivalent` for a survivor that eqy proves, the reason for a waived survivor, empty otherwise |

## Drawing

`draw_mutants.py` drew the table once, and it refuses to run again while
`mutants.tsv` exists. Never delete the table to draw again. A row leaves the
table only when it does not build or its line is gone, and a later draw may
only add rows:

```
python3 dv/mutants/draw_mutants.py --add control 1
python3 dv/mutants/draw_mutants.py --add data 2 --files lat_evt_log.sv
python3 dv/mutants/draw_mutants.py --add control 4 --match lock
python3 dv/mutants/draw_mutants.py --add data 3 --files lat_alloc_ivr.sv lat_dvfs_ivr.sv --variant ivr
```

This appends rows of the given class with ids after the highest id ever
issued, drawn from lines that no row uses, with a random source seeded by that
id. The table header keeps that id in its `# Highest id issued:` line, and
the draw raises it with every added row. The line stays when a row leaves the
table, so the id of a removed row is never issued again, even when it was the
highest. Keep the line when you edit the table. The draw stops when the line
is missing, because it cannot tell which ids were retired. `--table` draws
into another table in the same format, for a trial. `--files` limits the
draw to the named files of `rtl/`, and `--match` to
lines whose text matches a regular expression, so that new logic can be
given rows of its own. `--variant` draws only from the files in the file
list of that build (`rtl/lat_pmc_<variant>.f`), writes the build into the
`variant` column and picks the test of that build. A named file that the
build does not compile is refused. Without it, a row runs in the ivr build
when its file name ends in `_ivr` and in the rail build otherwise. The
script stops when fewer unused lines are left than were asked for. Commit the table before the new rows are run.

The candidate lines are the lines of `rtl/*.sv` outside the packages that
carry logic. Blank lines, comments, declarations, enum members, port lists,
instance connections, loop headers, generate checks, functions that only
size the design, assertions and everything between `` `ifndef SYNTHESIS ``
or `` `ifdef FORMAL `` and its `` `endif `` are left out. A line is control
when it is a condition or assigns a state, enable, handshake or counter
signal, and data otherwise. An address match (`o_hit`, `weight_hit`) is
control, because it enables the write and selects the read of its register.
That rule came with the split of the register tables and moved 28 lines from
data to control, none of which a row uses. `python3
dv/mutants/draw_mutants.py --list` prints both classes. GNU `shuf` draws
from them with a random source made from a fixed seed (15 lines of each in
the first draw), so a draw gives the same rows on the same RTL and table.

Each drawn line gets the first operator of this fixed list that applies to
its expression (the right-hand side of an assignment, or the whole line):

| Order | Operator | Change |
|---|---|---|
| 1 | `eq-to-ne`, `ne-to-eq` | `==` and `!=` swapped |
| 2 | `ge-to-gt`, `le-to-lt` | `>=` to `>`, `<=` to `<` |
| 3 | `lt-to-le`, `gt-to-ge` | `<` to `<=`, `>` to `>=` |
| 4 | `and-to-or`, `or-to-and` | `&&` and `\|\|` swapped |
| 5 | `bitand-to-bitor`, `bitor-to-bitand`, `xor-to-or` | Binary `&`, `\|` and `^` changed |
| 6 | `add-to-sub`, `sub-to-add` | Binary `+` and `-` swapped |
| 7 | `shl-to-shr`, `shr-to-shl` | `<<` and `>>` swapped |
| 8 | `drop-not`, `drop-invert` | `!` or `~` removed |
| 9 | `one-to-zero`, `zero-to-one` | `1'b1` and `1'b0` swapped, which flips a reset value in a reset branch |
| 10 | `fill-zero-to-one`, `fill-one-to-zero` | `'0` and `'1` swapped |
| 11 | `sized-plus-one`, `const-plus-one` | A constant plus one |
| 12 | `select-low-plus-one` | The low bound of a part-select plus one |
| 13 | `index-plus-one` | An index `[k]` made `[k + 1]` |

The first match on the line is changed.
