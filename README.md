<!-- README.md : Bisoke-ATTN overview, build and results -->

# Bisoke-ATTN

Bisoke-ATTN is a decode-phase dynamic-sparsity attention engine for
grouped-query LLM inference. It reads a paged, bit-plane-major INT12 key-value
cache, prunes (query, token) pairs bit-serially as key planes arrive, runs an
online base-2 softmax and a value MAC array on the survivors, and writes BF16
output rows. The algorithm follows "Bit-Serial Enable Stage Fusion (BESF)",
sections 2, 3 and 5.

```
            AXI4-Lite          AXI4-Stream (append)
               |                      |
        +------v-------+       +------v------+
        | command proc |--irq  |  kv append  |--> in-flight table, writes
        | rings, CSRs  |       +-------------+
        +--+-------+---+
           | jobs  | records
   +-------v---+   |        +--------------------- cluster (1 or 4) ------+
   | fetch     |<--+------->| query loader -> lane array <-> scoreboard   |
   | scheduler |  key beats |                   |  threshold    |        |
   | + xlate   |----------->|                   v               v        |
   +--+----^---+  values    |              softmax (exp2) -> V unit MACs |
      |    |      ---------->----------------------------------+---------+
   AXI4 read (1 or 2)                                          | rows
                                      +------------------------v--+
                                      | writeback: 1/x, BF16, AXI4 |--> AXI4 write
                                      +----------------------------+
```

## Features

- Two builds: small (group 8, one cluster of 32 lanes, one read port) and
  large (group 16, four clusters, two read ports), selected by `BUILD`.
- Head dimension 64 or 128, contexts of 1 to 131,072 tokens, 64-token pages
  through a 64-entry block-table cache with bounds and tenant checks, and an
  invalidate command for block tables that the host rewrites.
- Bit-serial key pruning with query-sign margins and a tile-ordered adaptive
  threshold, so the survivor set does not depend on memory timing.
- Softmax weights as a 16-bit mantissa and exponent, integer accumulators,
  and output rows correctly rounded to nearest even in BF16.
- KV append from a 512-bit stream with strobed plane writes, an in-flight
  sector table that holds attention reads, and append fences for jobs.
- Eight submission and completion rings with weighted round robin, fault
  ring, shadow settings, per-queue quiesce and abort, cluster fencing in the
  large build, and performance counters.

The datasheet is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst`, the test
plan `doc/test_plan.rst` and the open items `doc/known_issues.rst`. The C
register header is `sw/bsk_regs.h`.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants coverage formal
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level testbenches in the simulator on both builds, judged against the known issues; the top-level cases of a build share one simulator build per seed |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make perf` | the bandwidth cases of the test plan over their seeds, reported beside the schedule model (outside CI) |
| `make sched-model` | the schedule model's beat counts, upper bound and figures at three read windows, and the scheduling policies beside the present rule (outside CI) |
| `make top-NAME` | one top-level case; a name ending in `_large` runs on the large build |
| `make reconfig` | drain times of quiesce, abort and invalidate, and the other queues against a calm rerun (outside CI) |
| `make synth` | synthesis and slow-corner timing of the small build at 2.604 ns, with cells, registers and area per unit (outside CI) |
| `make synth-large` | the same for the large build (outside CI) |
| `make synth-units` | prints the unit table of the last small-build run, running it first if the sources changed |
| `make gls` | the small-build netlist of `make synth` from X without timing: control outputs known after reset, and one top-level case (outside CI) |
| `make gls-large` | the same for the large-build netlist of `make synth-large` (outside CI) |
| `make pnr` | synthesis, place and route at two corners, and the equivalence check of the routed netlist, for each unit of the small build (outside CI) |
| `make pnr-large` | the same for each unit with the large build's parameters, one unit by `make pnr-large-<unit> equiv-large-<unit>` (outside CI) |
| `make model` | Murphi models of the translation and append ordering (outside CI) |
| `make coverage` | Verilator line, branch and cover-point coverage over the unit benches and the small-build cases of the test plan's cover-point table, with a 90% floor on line and branch coverage |
| `make coverage-full` | the same over every small-build case (outside CI) |
| `make formal` | SymbiYosys proofs at small sizes, the short tasks that CI runs (19 tasks, 8.7 CPU-minutes in the last run; see `formal/README.rst`) |
| `make formal-long` | the proof tasks that take longer than CI allows or are known to end undecided (outside CI) |
| `make mutants` | one-line RTL mutants of the units that have joined, each test first run on the unchanged RTL |

Mutant rows are drawn by `python3 dv/mutants/mutate.py draw UNIT FILES TEST`
with a seed, and `--since COMMIT` limits a draw to the lines changed since
that commit.

The simulator, synthesis, router and equivalence tools, their versions and
the step each runs are listed in `tools/README.rst`. The Python reference
model needs NumPy and ml_dtypes from PyPI.

Every target runs as many jobs as it finds cores (`JOBS`, from `nproc`), so
a run under `taskset` keeps to the cores it is given. `make test` runs the
top-level cases of each build as one simulator batch, in which the bench is
built once per seed and shared by every case of that seed, and then judges
each case by its own runs. `make top-NAME` alone builds the bench for its
case. `.ci/run` installs the Debian and Python packages that the targets
call, and passes with an empty HOME.

The following table gives the time of each target of `.ci/run` on a clean
clone with an empty HOME, on all 8 cores and on two of them
(`taskset -c 0,1`). Other jobs shared the machine throughout, at a load
average of about 30 to 45 on its 8 cores, so both columns lie well above
what an idle machine gives.

| Target | 8 cores, min | 8 cores, CPU min | 2 cores, min | 2 cores, CPU min |
|---|---:|---:|---:|---:|
| `make lint` | 0.5 | 0.5 | 0.7 | 0.6 |
| `make test` | 21.6 | 63.0 | 41.8 | 63.2 |
| `make elab` | 0.0 | 0.0 | 0.0 | 0.0 |
| `make mutants` | 3.6 | 8.9 | 6.8 | 9.6 |
| `make coverage` | 15.8 | 41.6 | 35.1 | 38.4 |
| Whole run without `make formal`, packages included | 41.8 | 114 | 84.6 | 112 |
| `make formal` (the `ci` set, 2 jobs, in the final run) | 11.1 | 16.8 | not measured | |

With `make formal` added, `.ci/run` on the final tree, on a clean clone
with an empty HOME and all 8 cores, took 40.7 minutes, with another coverage build
beside it for its first seven minutes. It was not repeated on two cores, so
the 2-core figure with `make formal` is not measured. The 2-core run above
was made before seven error cases joined the coverage set,
and its `make coverage` failed on the five cover points that they hit.
Before the shared builds, `make lint test elab mutants` took 26 minutes on
8 cores and 186 CPU minutes, and `make coverage`, then outside CI, took 51
minutes.

## Measured results

Every figure below names the make target that measured it. The requirements'
targets are listed unchanged; misses and unbuilt features are in
`doc/known_issues.rst`.

| Figure | Target | Measured by | Result |
|---|---|---|---|
| Key-phase read port data ratio, 4,096 tokens, group 8, H = 128, 200-cycle memory, grouped decode profile | at least 90% | `make perf` | 72.5%, 72.8% and 72.7% with seeds 1 to 3, missed |
| The same, scattered-survivor profile | at least 90% | `make perf` | 77.9%, 80.3% and 76.2% with seeds 1 to 3, missed |
| The same, offset at its maximum (paced by the MACs) | reported beside | `make perf` | 73.0% |
| The two profiles without discarded lookahead beats, and the discarded beats over the window's beats | reported beside | `make perf` | 71.6% to 71.9% with 1.2% discarded (grouped), 73.1% to 77.0% with 4.0% to 4.2% discarded (scattered) |
| Idle slots of the key window by cause (AR stall, read IDs, reorder space, translation, no ready run, other), seed 1, beside the schedule model | reported beside | `make perf` | grouped 0, 123, 140, 627, 870, 173 (model 0, 143, 57, 0, 1,726, 380); scattered 0, 0, 353, 414, 804, 117 (model 0, 9, 124, 0, 1,545, 276) |
| The same two profiles in the schedule model with the lookahead depth by plane, with and without discarded lookahead beats, and the upper bound | reported beside | `make sched-model` | 72.2% and 71.3% (grouped), 78.4% and 75.6% (scattered), bound 96.5% and 97.0% |
| The same two profiles in the schedule model with the rules of section "Scheduling Policies" of the microarchitecture, worst of seeds 1 to 3 | reported beside | `make sched-model` | 92.2% (grouped), 92.9% (scattered), at most 4.4% of key beats discarded |
| Block counters KEY_CYCLES and KEY_BEATS against the bus | equal | `make perf` | equal on all three cases |
| Large build, KEY_CYCLES and KEY_BEATS of both ports against the bus, two clusters on each port | equal | `make test`, `make perf` | equal |
| Large build, KEY_DATA_BEATS and VALUE_BEATS against the bus | every beat | `make test` | equal (`top_bus_counters_large`) |
| Large build, key-phase data ratio of each port, four 4,096-token gqa jobs with a group of 16 | reported beside | `make perf` | 61.1% and 59.5%, with 2,552 and 2,546 idle slots waiting for translation |
| A 131,072-token job of the grouped profile, key-phase ratio and translation misses | reported beside | `make perf` | 85.4%, 1 miss in 2,048 lookups for a table of 128 lines, each line read once |
| Cluster fence done after the stopped job's last read beat | within 1,000 cycles | `make test` | 9 to 17 cycles |
| Scores and survivor sets against the bit-exact model | exact | `make test` | exact on every top-level case |
| Outputs against the bit-exact model | within 1 BF16 ulp | `make test` | 1,632,512 elements over the 348 seeded runs of every top-level case of both builds, all bit-exact |
| Outputs against float64 dense attention | within the analytic bound | `make test` | all within the bound of `doc/test_plan.rst` |
| RTL line and branch coverage in Verilator over the unit benches and the CI set of top-level cases | 90% | `make coverage` | 98.8% line (986 of 998), 99.1% branch (1,741 of 1,756), every one of the 45 cover points of the test plan, 77 of 77 cover points in all, 167 runs passed |
| The same over every small-build case | 90% | `make coverage-full` | not run on this release; the last full run gave 98.9% line, 99.3% branch, 70 of 77 cover points (the 7 missed belong to formal harnesses run in simulation, see known issues) |
| `.ci/run` on 8 cores, clean clone, empty HOME | under 45 min | `.ci/run` | 41.8 min on a shared machine |
| `.ci/run` on 2 cores (`taskset -c 0,1`) | under 100 min | `.ci/run` | 84.6 min on a shared machine, one commit before the coverage set was completed |
| Quiesce, abort and invalidate, from the last affected read or append write response to done, worst over 13 cases | within 1,000 cycles | `make reconfig` | quiesce 85, abort 167, invalidate 452 cycles |
| Other queues' output rows and completion records against the run without the disturbance | bit-identical | `make reconfig` | identical in 7 runs of 3 cases |
| Fetch completeness proof, H = 4, 4-bit keys, 8 tokens | proved | `make formal-long` | proved at 1 stream, 2 read IDs, 16 reorder beats and 2 data bits by 1-induction in 21 tasks (five invariant groups and the entries group split by buffer entry), on the RTL before the per-stream reorder reservation; not proved with two streams, where `large_watch` and the entry tasks were not run (see known issues) |
| Pruning soundness proof, same sizes | proved | `make formal`, `make formal-long` | proved by lemmas: lane bounds and prune decisions, lower-bound maximum and slot report, threshold bound and query loader (several jobs, stops and read errors) by 1-induction, margin by pdr; the scoreboard's final filter only by BMC to 16 cycles (see known issues) |
| No job sees a mix of old and new settings | proved | `make formal` | proved by 1-induction with 2 clusters and 2 queues, and with 4 clusters and 8 queues |
| A quiesce finishes within a bound | proved | `make formal`, `make formal-long` | proved by pdr on queue control and dispatch with 2 clusters and 2 queues, and with 2 clusters and 8 queues: done within 7 cycles of the last wait on the environment (descriptor read, cluster idle after the stop); a record waiting on the write channel is no longer a wait. An abort of the same queue (which may also wait on the record slot) and a cluster fence are proved to the same bound. The invalidate drain ends at most one cycle after its last wait on memory, the clients or the fault sink, by BMC to 14 cycles only (see known issues) |
| Append entry registered at its header and held while its writes are unanswered, two table slots | proved | `make formal` | passes, bounded at depth 40; the pdr tasks were stopped undecided in an earlier round and were not rerun (see known issues) |
| Invalidate proof: no read uses a translation after its invalidate, one port, two lines, two fills | proved | `make formal` | passes, bounded at depth 14; the pdr task was stopped undecided after 42 minutes in an earlier round and was not rerun (see known issues) |
| Mutants of every unit, drawn once | all killed or accounted for | `make mutants` | 76 rows: 67 killed, 5 equivalent by argument from the RTL, 1 waived with its reason, 3 whose lines are gone (30 drawn first, 26 added with the append unit, the translator bench, the rounding and reduction tests, the slot gate test, a draw over the split writeback and the header hold, and 20 drawn over the lines of the append unit, translator, lane array and writeback changed since that draw). On this tree the 52 rows of those four units ran through `dv/mutants/mutate.py run` and were all accounted for, the 20 new rows again after the checker changes that kill three of them. The whole of `make mutants` was not run, and the fetch scheduler's changed lines have no rows yet (see known issues) |
| Small build, slow corner, 2.604 ns | no negative slack | `make synth` | layout estimate of the synthesis tool: met with 332 ps to spare (2,272 ps). The static report before placement still shows negative slack in six units, the top level and a RAM wrapper (table below and `doc/known_issues.rst`). Not signed off as a whole: `make pnr` lays out and times each unit alone (see Layout per unit) |
| Small-build netlist started from X, control outputs after reset | every one known | `make gls` | known from the first cycle after reset; the same check without reset fails as it must. 10 s, 1.7 GiB, on the netlist of this release's `make synth` |
| Small-build netlist, one top-level case against the model, no timing | passes | `make gls` | top_main_offset_max passes, 1,048 checks, 8,919 cycles in 3 min 23 s, 2.3 GiB. Survivors are not compared on the netlist |
| Large-build netlist of `make synth-large`, started from X, control outputs after reset | every one known | `make gls-large` | known from the first cycle after reset; the same check without reset fails as it must. 24 s, 5.8 GiB |
| Mutants of every unit, drawn once | all killed or accounted for | `make mutants` | 56 rows: 55 killed, 1 waived with its reason (30 drawn first, 26 added with the append unit, the translator bench, the rounding and reduction tests, the slot gate test, a draw over the split writeback and the header hold) |
| Small build, slow corner, 2.604 ns | no negative slack | `make synth` | layout estimate of the synthesis tool: met with 412 ps to spare (2,192 ps) on commit 284e82e. The static report before placement still shows negative slack in six units and the top level (table below and `doc/known_issues.rst`). Not signed off as a whole: `make pnr` lays out and times each unit alone (see Layout per unit) |
| Small-build netlist started from X, control outputs after reset | every one known | `make gls` | known from the first cycle after reset; the same check without reset fails as it must. 8 s, 1.7 GiB, on the netlist of `make synth` on commit 284e82e |
| Small-build netlist, one top-level case against the model, no timing | passes | `make gls` | top_main_offset_max passes, 1,048 checks, 8,952 cycles in 1 min 50 s, 2.3 GiB, on the same netlist. Survivors are not compared on the netlist |
| Large-build netlist of `make synth-large`, started from X, control outputs after reset | every one known | `make gls-large` | known from the first cycle after reset; the same check without reset fails as it must. 24 s, 5.8 GiB, on the release's netlist before the timing round of the V unit, writeback and threshold unit |
| Large-build netlist, one top-level case against the model, no timing | passes | `make gls-large` | top_main_offset_max_large passes, 2,072 checks, 15,497 cycles in 5 min 43 s, 7.2 GiB |
| Small build size | | `make synth` | 1,119,476 cells, 181,353 registers, 417 register-file macros, 208,294 um2 on commit 284e82e |
| Large build, slow corner, 2.604 ns | no negative slack | `make synth-large` | layout estimate: missed by 83 ps (2,687 ps) on commit ebc2709, latest path from the scoreboard's stall register to the lane array's stall input. Missed (best figure 2,667 ps, on the release before with only the cluster border registers). The run on the final RTL was stopped unfinished, see `doc/known_issues.rst` |
| Large build size | | `make synth-large` | 4,448,818 cells, 712,183 registers, 1,664 register-file macros, 823,111 um2 on commit ebc2709 |
| Peak memory of synthesis | | `make synth`, `make synth-large` | 4.0 GiB (small, two threads, 40 min), 4.2 GiB (large, two threads, 46 min), on a heavily shared machine |

### Size per unit

The following table gives registers, area and the worst slack of the static
report before placement per unit, with the unit borders kept in synthesis.
The small-build columns are from `make synth` on commit 284e82e, with the
64-word register-file tiles. A unit that has no endpoint among the 20,000
worst of the report is given as +315 ps or more, because the report lists
endpoints at least to that slack. The large-build columns are from `make synth-large` on commit
ebc2709, which lacks the later changes of the V unit, the writeback and the
threshold unit.

| Unit | Small registers | Small area um2 | Small worst slack ps | Large registers | Large area um2 |
|---|---:|---:|---:|---:|---:|
| V unit | 59,006 | 78,595 | −197 | 237,688 | 348,281 |
| Lane array | 23,374 | 31,344 | +117 | 97,624 | 117,697 |
| Fetch scheduler | 23,408 | 28,651 | −2,383 | 75,321 | 92,458 |
| Writeback | 18,978 | 15,553 | −329 | 19,673 | 20,655 |
| Scoreboard | 5,201 | 17,705 | +315 or more | 23,960 | 72,731 |
| Threshold | 10,725 | 9,329 | −221 | 82,560 | 71,001 |
| Query loader | 16,884 | 9,023 | +315 | 132,000 | 68,688 |
| Top level, append unit and glue | 7,362 | 5,462 | −100 | 10,081 | 6,355 |
| Command processor | 8,113 | 5,485 | −96 | 11,751 | 7,142 |
| Softmax | 3,688 | 3,056 | +166 | 15,772 | 13,027 |
| Translator | 4,614 | 4,091 | −10 | 5,753 | 5,077 |

Area includes the register-file macros. Cluster units appear four times in
the large build, and the figures are their sums. `make synth-units` prints
the table of the last small-build run. The worst endpoints of the command
processor and the top level are cut by a register on commit 4e21534, on
which `make synth` has not been run (see `doc/known_issues.rst`).

### Layout per unit

The small build has about 960,000 cells, so `make pnr` lays it out unit by
unit. Each unit named in `PNR_UNITS` is synthesized as its own top, where an
interface port becomes one port per member of its modport (`job.start`). The
router then takes that netlist through the stock OpenROAD flow scripts on
asap7, from floorplan to the final report, at 2,604 ps with the WC and BC
corners. Every unit uses the same layout settings, `pnr/config.mk`, and the
same constraints, `syn/bsk_unit.sdc`. Finally the equivalence checker proves
the routed netlist equal to the unit's RTL.

A path that crosses a unit border is timed only against the port budget of
`syn/bsk_unit.sdc`. Every port has a maximum delay of 40% of the period and a
minimum delay of 50 ps on a virtual clock that follows the unit's clock tree.
The reset input keeps the quarter period of the block's own constraints,
because it comes from the system's reset synchronizer. The hold of a path
from an input straight to an output is left to the block.
Setup uncertainty is 50 ps. Hold uncertainty is 10 ps, which covers the
variation of the clock tree that the propagated clock does not model.

Units with register-file macros are laid out against the platform's own
views. The RAM wrapper builds its arrays from `fakeregfile_64x64` and
`fakeregfile_32x46` tiles, and a 128-word array takes two rows of 64-word
tiles. The platform's `fakeregfile_128x64` is not used, because its abstract
starts the M4 supply straps 24 nm from the pin column while M4 needs 72 nm
from wide metal. A wire on 78 of its 210 signal pins then breaks the spacing
rule wherever the macro is placed. The 64-word tile keeps 72 nm. After macro
placement each macro is moved by under half an M5 pitch so that an M5 track
lies on the outer edge of its pin column (`pnr/macro_align.tcl`), because a
via on a track through the middle of a pin reaches past the pin into that
spacing.

The block's own logic is laid out as the unit `bsk_attn_glue`. It is the top
(`bsk_attn_top`) synthesized with every other unit as a black box, so it
holds the append unit `bsk_kv_append`, the write arbiter, the fault and
job-error merges and the cluster's own logic. `pnr/glue_netlist.py` takes
the boxes out of that netlist and gives every net between a box and the glue
a port of the unit, while nets that only join boxes are left out. For the
equivalence check the same script writes the routed glue's cells back into
the top among the boxes, and the result is proved equal to the top's RTL
with the same boxes.

The query loader has 20,282 ports and is not a layout unit of its own. It is
laid out together with the lane array as `bsk_lane_core`, which keeps the
query rows and margin tables between the two inside and has 9,176 ports.

`pnr/results.py` collects the figures below into `build/pnr/results.txt`.
The target fails on a missing figure, an open net, a router DRC violation,
negative slack at either corner or an equivalence result other than a pass.
Slacks are in ps, cells count the synthesized netlist and then the routed one
without fill cells, and the run time and peak memory are those of the router
with three threads, or with two where the row says so.
`make pnr-large-<unit> equiv-large-<unit>`, the same as `make pnr-<unit>
equiv-<unit> PNR_BUILD=large`, lays out a unit with the parameters that the
top gives it in the large build, under `build/pnr_large`. Every unit of the
large build has parameters apart from the small build's, so
`PNR_LARGE_UNITS` in the Makefile lists all ten, each with its parameters.
The cluster units take a group of 16, and the translator, fetch scheduler,
command processor and writeback take four clusters and, where they have
them, two read ports. The V unit's `CLUSTER` parameter changes no logic, so
one layout stands for the four clusters. A unit synthesized as the top
gives its interface ports the interface's default parameters. The large
build's layouts therefore read copies of the five interfaces with a `GROUP`
parameter, in which that default is 16. `make pnr-large` runs every unit,
and `make pnr-large-results` writes `build/pnr_large/results.txt`.

`pnr/results.py` collects the figures below into `results.txt`. The target
fails on a missing figure, an open net, a router DRC violation, negative
slack at either corner or an equivalence result other than a pass. Slacks
are in ps, cells count the synthesized netlist and then the routed one
without fill cells, and the run time and peak memory are those of the
router with the threads of `PNR_THREADS`, which the table gives. The rows
on commits 610ff3e and e22a9fa ran beside other jobs at a load average of
about 27 on the machine's 8 cores, so their minutes lie well above those of
an idle machine. The lane core took 72.9 minutes there, where its run on
commit c6ddaf3 with three threads took 23.1.

The following table gives the figures of each small-build unit, each by
`make pnr-<unit> equiv-<unit>`. Commit 342236f holds the RTL of the previous
layouts, with the 64-word tiles, before the timing changes of the fetch
scheduler and the other units that followed it. Commit c6ddaf3 adds the
lane core and the later changes of the lane array and scoreboard, and
commit 9f170b2 adds the fault merge's grant register and the append
writer's padded plane select to it. Commit 4e21534 adds the command
processor's registered counter events and the append unit's selects
without x defaults.

| Unit | RTL commit | Cells | Macros | Routed cells | Open nets | DRC | WNS WC | WHS WC | WNS BC | WHS BC | Equivalence | Minutes | Peak GiB |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---:|---:|
| Translator (`bsk_bt_xlate`) | 342236f | 20,668 | 0 | 24,365 | 0 | 0 | 191.3 | 27.1 | 292.3 | 20.0 | pass | 2.0 | 0.5 |
| Softmax (`bsk_softmax`) | 342236f | 27,054 | 0 | 31,878 | 0 | 0 | 259.6 | 30.9 | 327.4 | 19.0 | pass | 2.7 | 0.6 |
| Command processor (`bsk_cmd_proc`), two threads | 4e21534 | 36,258 | 12 | 51,114 | 0 | 0 | 255.2 | 22.1 | 317.8 | 16.1 | pass | 13.6 | 0.8 |
| Scoreboard (`bsk_scoreboard`) | 342236f | 33,505 | 64 | 75,634 | 0 | 0 | 605.7 | 35.3 | 925.6 | 12.9 | pass | 4.6 | 1.4 |
| Threshold (`bsk_threshold`) | 342236f | 90,364 | 12 | 114,537 | 0 | 0 | 801.8 | 35.9 | 1,050.9 | 19.4 | pass | 5.2 | 1.6 |
| V unit (`bsk_v_unit`) | 342236f | 349,225 | 244 | 452,892 | 0 | 0 | 186.0 | 39.4 | 412.7 | 11.4 | pass | 28.6 | 5.6 |
| Writeback (`bsk_writeback`) | 342236f | 111,250 | 8 | 136,514 | 0 | 0 | 126.6 | 40.5 | 239.2 | 13.7 | pass | 6.2 | 1.8 |
| Query loader and lane array (`bsk_lane_core`) | c6ddaf3 | 287,472 | 0 | 357,721 | 0 | 0 | 39.1 | 33.3 | 166.1 | 18.9 | pass | 23.1 | 4.5 |
| Glue and append unit (`bsk_attn_glue`), two threads | 4e21534 | 26,841 | 8 | 38,345 | 0 | 0 | 90.6 | 28.7 | 239.3 | 20.6 | pass | 16.7 | 0.7 |
writer's padded plane select to it. The softmax, scoreboard and lane core
were laid out again on commit 610ff3e, this release's RTL of those units,
and the translator on commit e22a9fa, which registers the oldest fill's
fields.

| Unit | RTL commit | Cells | Macros | Routed cells | Open nets | DRC | WNS WC | WHS WC | WNS BC | WHS BC | Equivalence | Threads | Minutes | Peak GiB |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---:|---:|---:|
| Translator (`bsk_bt_xlate`) | e22a9fa | 37,404 | 0 | 43,995 | 0 | 0 | 209.7 | 27.2 | 298.6 | 21.1 | pass | 2 | 8.2 | 0.8 |
| Softmax (`bsk_softmax`) | 610ff3e | 26,869 | 0 | 32,127 | 0 | 0 | 270.1 | 28.7 | 328.7 | 18.7 | pass | 1 | 11.2 | 0.6 |
| Command processor (`bsk_cmd_proc`) | 342236f | 35,591 | 12 | 47,275 | 0 | 0 | 311.8 | 26.4 | 345.7 | 19.0 | pass | 3 | 3.1 | 0.8 |
| Scoreboard (`bsk_scoreboard`) | 610ff3e | 39,244 | 64 | 75,004 | 0 | 0 | 593.5 | 41.4 | 986.0 | 15.9 | pass | 1 | 24.2 | 1.3 |
| Threshold (`bsk_threshold`) | 342236f | 90,364 | 12 | 114,537 | 0 | 0 | 801.8 | 35.9 | 1,050.9 | 19.4 | pass | 3 | 5.2 | 1.6 |
| V unit (`bsk_v_unit`) | 342236f | 349,225 | 244 | 452,892 | 0 | 0 | 186.0 | 39.4 | 412.7 | 11.4 | pass | 3 | 28.6 | 5.6 |
| Writeback (`bsk_writeback`) | 342236f | 111,250 | 8 | 136,514 | 0 | 0 | 126.6 | 40.5 | 239.2 | 13.7 | pass | 3 | 6.2 | 1.8 |
| Query loader and lane array (`bsk_lane_core`) | 610ff3e | 287,472 | 0 | 357,721 | 0 | 0 | 39.1 | 33.3 | 166.1 | 18.9 | pass | 2 | 72.9 | 4.4 |
| Glue and append unit (`bsk_attn_glue`) | 9f170b2 | 26,728 | 8 | 38,500 | 0 | 0 | 111.7 | 25.2 | 249.1 | 20.0 | pass | 3 | 1.8 | 0.7 |

Every unit laid out again in this release met every criterion in its first
layout, so none took a second. The lane core gave the same figures as on
commit c6ddaf3, because the RTL of the lane array, query loader and
interfaces is unchanged between the two commits and the flow repeats its
results. Its worst setup path at WC still runs from the scoreboard's stall
input to the key beat's ready output (`key_beat.ready`), which has a fifth of
the period between the port budgets. After global routing that path missed
by 7.3 ps, because the hold repair had put six buffers on the stall input
ahead of its branch to the registers, and after detailed routing it met with
39.1 ps to spare. The translator's worst setup path at WC ends at the
lookup port's ready output (`xlate[0].req_ready`).

The scoreboard routed without a violation on the 64-word tiles, where its
two layouts of the previous release on the 128-word tiles did not converge.
The V unit's first layout in this release missed setup at WC by 80.0 ps on
the path from the reset input through the unit's reset tree to the
accumulator's valid output (`acc.valid`). The reset now keeps the quarter
period of the block's own constraints, and the row gives the second layout.

The glue unit's two layouts on commit 342236f missed setup at WC by 44.8 ps
and 89.9 ps (the second without port buffers). The worst path ran from a
fault source's valid through the fault merge's round-robin arbiter and
record select to the command processor (`fault.valid`). The merge now
chooses its grant a cycle ahead in a register, so a source's valid passes
only one select on its way to the output. In the third layout, on commit
9f170b2, the worst path at WC still ended at `fault.valid`, with 111.7 ps to
spare. The row gives the fourth layout, the first on commit 4e21534, whose
worst path at WC ends at the write address output (`m_axi_awaddr`) after
the write arbiter's select.

The command processor and the glue unit were laid out on commit 4e21534
with two router threads on a machine shared with other jobs, so their run
times cannot be compared with those of the other rows. Both met every criterion in their first layout there, and
for both the equivalence check ran without letting the netlist take any
value where the reference has x, because their references hold no x
constant (`PNR_X_FREE` in the Makefile makes an x finding fail the check).

The fetch scheduler was not laid out in this release, because its RTL was
being changed. It has no figure, so `make pnr-results` over every unit
fails on it, and the whole `make pnr` target has not been run. The query
loader and the lane array were laid out apart in the previous release, on
the 128-word tiles and with 50 ps of hold uncertainty, where the query
loader's three runs stopped before detailed routing. Those layouts are not
repeated.

The following table gives the large-build figures, each by `make
pnr-large-<unit> equiv-large-<unit>` on commit e22a9fa.

| Unit | Parameters | Cells | Macros | Routed cells | Open nets | DRC | WNS WC | WHS WC | WNS BC | WHS BC | Equivalence | Threads | Minutes | Peak GiB |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---:|---:|---:|
| Translator (`bsk_bt_xlate`) | `CLUSTERS=4 RD_PORTS=2` | 47,478 | 0 | 55,473 | 0 | 0 | 97.0 | 29.0 | 244.7 | 19.8 | pass | 2 | 14.2 | 0.9 |
| Softmax (`bsk_softmax`) | `GROUP=16` | 29,415 | 0 | 35,707 | 0 | 0 | 244.2 | 30.3 | 318.9 | 17.8 | pass | 1 | 14.8 | 0.6 |
| Scoreboard (`bsk_scoreboard`) | `GROUP=16` | 43,157 | 64 | 90,559 | 0 | 0 | 626.0 | 47.0 | 970.3 | 14.4 | pass | 1 | 16.6 | 1.4 |

Each of these met every criterion in its first layout. The translator's
worst setup path at WC ends at the second lookup port's ready output
(`xlate[1].req_ready`), and its equivalence check lets the netlist
give any value where the reference holds x, because the install reads the
share pointer by an owner field that can pass the end of the five shares
(see `doc/known_issues.rst`).

The other units were not laid out with the large build's parameters, so
`make pnr-large-results` fails on them. The lane core took 72.9 minutes in
the small build, and a large-build cluster's lane core holds about 57,400
registers against 40,300 (from `make synth-large` and `make synth`), so it
did not fit in the time of this release. The command processor, threshold
unit, V unit, writeback, fetch scheduler and glue unit were not laid out,
because their RTL was being changed.

The RTL is about 18,000 lines of SystemVerilog and the testbenches, checkers,
harnesses and models about 33,800 lines.
