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
| `make lint` | Verilator `-Wall` and slang on both builds, the two builds at once |
| `make test` | unit and top-level testbenches in the simulator on both builds, judged against the known issues; the top-level cases of a build share one simulator build per seed |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make perf` | the bandwidth cases of the test plan, each seed on its own draw of the profile's data, reported beside the schedule model; fails when a judged draw (16 of each profile, issue and random return order) is under 90% (outside CI, `PERF_JOBS` runs at once) |
| `make sched-model` | the schedule model's beat counts, upper bound and figures at three read windows, and the scheduling policies beside the present rule (outside CI) |
| `make top-NAME` | one top-level case; a name ending in `_large` runs on the large build |
| `make reconfig` | drain times of quiesce, abort and invalidate, and the other queues against a calm rerun (outside CI) |
| `make synth` | synthesis and slow-corner timing of the small build at 2.604 ns, with cells, registers and area per unit (outside CI) |
| `make synth-large` | the same for the large build (outside CI) |
| `make synth-units` | prints the unit table of the last small-build run, running it first if the sources changed |
| `make gls` | the small-build netlist of `make synth` from X without timing: control outputs known after reset, and one top-level case (outside CI) |
| `make gls-large` | the same for the large-build netlist of `make synth-large` (outside CI) |
| `make pnr` | synthesis, place and route at two corners, and the equivalence check of the routed netlist, for each unit of the small build (outside CI) |
| `make pnr-synth-<unit>` | the synthesis stage of a unit's layout alone, with its port budget and the list of its feed-through paths (outside CI) |
| `make retime-<unit>` | a routed unit timed again under the present constraints, into `retime.txt` (outside CI) |
| `make pnr-large` | the same for each unit with the large build's parameters, one unit by `make pnr-large-<unit> equiv-large-<unit>` (outside CI) |
| `make model` | Murphi models of the translation and append ordering (outside CI) |
| `make coverage` | Verilator line, branch and cover-point coverage over the unit benches and the small-build cases of the test plan's cover-point table, with a 90% floor on line and branch coverage |
| `make coverage-full` | the same over every small-build case (outside CI) |
| `make formal` | SymbiYosys proofs at small sizes, the short tasks that CI runs (20 tasks, as many at once as there are cores, about 5.5 CPU-minutes in the last run; see `formal/README.rst`) |
| `make formal-long` | the proof tasks that take longer than CI allows or are known to end undecided (outside CI) |
| `make mutants` | one-line RTL mutants of the units that have joined, each test first run on the unchanged RTL |
| `make mutant-equiv` | the equivalence proofs of the mutant rows that name one, each on a mutated copy of its unit (outside CI) |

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

On a clean clone of commit fb8116d with an empty HOME, pinned to 6 of the
8 cores beside a 2-core run of the same, `.ci/run` passed in 35.2 minutes
(`make test` with its small-build batch in 7.2 minutes and its large-build
batch in 10.4, and `make formal` in 1.3 minutes).
Pinned to the other 2 cores at the same time, on the same commit, it
passed in 93.0 minutes (`make test` with its batches in 20.5 and 31.0
minutes, and `make formal` in 3.1). That is inside the 120 minutes that CI
allows but above the 45 minutes aimed at (see `doc/known_issues.rst`).

## Measured results

Every figure below names the make target that measured it. The requirements'
targets are listed unchanged, and misses and unbuilt features are in
`doc/known_issues.rst`. Figures taken on an earlier commit than the release
name it.

| Figure | Target | Measured by | Result |
|---|---|---|---|
| Key-phase read port data ratio, 4,096 tokens, group 8, H = 128, 200-cycle memory, grouped decode profile, 16 draws in issue order and 16 in random order | at least 90% | `make perf` | on commit 89d63ea: 79.0% to 93.5% (median 88.3%) and 78.5% to 92.1% (median 87.8%), 24 of 32 draws under 90%, missed (see known issues) |
| The same, scattered-survivor profile | at least 90% | `make perf` | 69.3% to 96.9% (median 92.1%) and 63.2% to 95.8% (median 91.8%), 4 of 32 draws under 90%, missed |
| The same, keys with a few tokens shifted toward one or eight query directions, 16 draws each | at least 90% | `make perf` | one direction 94.4% to 96.6%, none under; eight directions 85.7% to 97.2%, 5 under, missed |
| Discarded lookahead beats over the window's beats, 4,096-token draws | under 5% | `make perf` | at most 5.0% but on gqa draw 1, which discards 7.3% (issue order) and 7.4% (random order), missed |
| The offset at its maximum (paced by the MACs) | reported beside | `make perf` | 65.7% |
| Block counters KEY_CYCLES and KEY_BEATS against the bus | equal | `make perf` | equal on every case |
| Large build, KEY_DATA_BEATS and VALUE_BEATS against the bus | every beat | `make test` | equal (`top_bus_counters_large`) |
| Large build, key-phase data ratio of the read ports, four 4,096-token gqa jobs with a group of 16 | reported beside | `make perf` | 71.6% |
| A 131,072-token job of the grouped profile, key-phase ratio and discarded key beats | reported beside, discards under 5% | `make perf` | 86.8% (76.7% without discarded beats), 11.6% of key beats discarded, missed |
| Cluster fence done after the stopped job's last read beat | within 1,000 cycles | `make test` | 9 to 17 cycles |
| Scores and survivor sets against the bit-exact model | exact | `make test` | exact on every top-level case |
| Outputs against the bit-exact model | within 1 BF16 ulp | `make test` | every element of every top-level case of both builds bit-exact |
| Outputs against float64 dense attention | within the analytic bound | `make test` | all within the bound of `doc/test_plan.rst` |
| RTL line and branch coverage in Verilator over the unit benches and the CI set of top-level cases | 90% | `make coverage` | 98.5% line (1,057 of 1,073), 99.1% branch (1,875 of 1,892), 77 of 77 cover points, on commit fb8116d |
| Quiesce, abort and invalidate, from the last affected read or append write response to done, worst over 15 cases | within 1,000 cycles | `make reconfig` | quiesce 27, abort 190, invalidate 112 cycles, on 0c30cca |
| Other queues' output rows and completion records against the run without the disturbance | bit-identical | `make reconfig` | identical in 7 runs, on 0c30cca |
| Fetch completeness proof, H = 4, 4-bit keys, 8 tokens | proved | `make formal-long` | proved at 1 stream, 2 read IDs, 16 reorder beats and 2 data bits by 1-induction in 21 tasks on the final RTL, with the read lists and read credits of the read port left out of the harness; not proved with two streams (see known issues) |
| Pruning soundness proof, same sizes | proved | `make formal`, `make formal-long` | proved by lemmas: lane bounds and prune decisions, lower-bound maximum and slot report, threshold bound and query loader (several jobs, stops and read errors) by induction, margin by pdr; the scoreboard's final filter only by BMC to 16 cycles (see known issues) |
| No job sees a mix of old and new settings | proved | `make formal` | proved by 1-induction with 2 clusters and 2 queues, and with 4 clusters and 8 queues |
| A quiesce, an abort and a cluster fence finish within a bound | proved | `make formal`, `make formal-long` | proved by pdr on queue control and dispatch: done within 7 cycles of the last wait on the environment |
| The invalidate drain ends at most one cycle after its last wait on memory, the clients or the fault sink | proved | `make formal` | proved by 3-induction at one cluster, two lines and two fills |
| Append entry registered at its header and held while its writes are unanswered | proved | `make formal` | bounded: BMC to depth 40 on the final RTL; the 4-induction with invariants at two table slots passed on the append unit before its timing change and fails its induction step on the final RTL (see known issues) |
| No read uses a translation after its invalidate | proved | `make formal` | proved by 3-induction with invariants at one port, two lines and two fills (`invalidate:induction`) |
| Mutants of every unit | all killed or accounted for, at most two waived | `make mutants` | 82 rows: 70 killed, 6 equivalent (3 proved by `make mutant-equiv`, 3 argued), 3 waived with their reasons, 3 whose lines are gone; one waiver more than allowed (see known issues). Six rows were drawn over the fetch window's changed lines on this release |
| Small build, slow corner, 2.604 ns | no negative slack | `make synth` | layout estimate of the synthesis tool: met with 413 ps to spare (2,191 ps) on the RTL of the release before this one, 4.4 GiB; not run on this release's RTL. The static report before placement still shows negative slack in the fetch scheduler (−924 ps), the top level (−88 ps) and the command processor (−41 ps) (table below and `doc/known_issues.rst`). Not signed off as a whole: `make pnr` lays out and times each unit alone (see Layout per unit) |
| Small-build netlist started from X, control outputs after reset | every one known | `make gls` | known from the first cycle after reset; the same check without reset fails as it must, on the netlist of commit 284e82e |
| Small-build netlist, one top-level case against the model, no timing | passes | `make gls` | top_main_offset_max passes, 1,048 checks, on the netlist of commit 284e82e. Survivors are not compared on the netlist |
| Large build, slow corner, 2.604 ns | no negative slack | `make synth-large` | missed by 83 ps (2,687 ps) on commit ebc2709, best 2,667 ps on the release before; not run on the final RTL (see known issues) |
| Large-build netlist from X and one top-level case | every control output known, passes | `make gls-large` | known after reset, and top_main_offset_max_large passes with 2,072 checks in 7.2 GiB, on the netlist of the release before |
| Layout of every small-build unit at WC and BC, routed netlist equal to the RTL | no negative slack, 0 DRC, equivalence passes | `make pnr-<unit> equiv-<unit>` | met by all ten units on their final RTL under the present unit budget (table below) |
| Layout of every large-build unit at WC and BC, routed netlist equal to the RTL | no negative slack, 0 DRC, equivalence passes | `make pnr-large-<unit> equiv-large-<unit>` | met by nine units on their final RTL; the fetch scheduler misses setup at WC by 119.3 ps (table below, known issues) |

### Size per unit

The following table gives cells, registers, area and the worst slack of
the static report before placement per unit, with the unit borders kept in
synthesis. The small-build columns are from `make synth` on the RTL of the release
before this one,
with the 64-word register-file tiles. The large-build columns are from
`make synth-large` on commit ebc2709, which lacks the later changes of the
V unit, the writeback, the threshold unit and the fetch window's scheduling
rules.

| Unit | Small cells | Small registers | Small macros | Small area um2 | Small worst slack ps | Large registers | Large area um2 |
|---|---:|---:|---:|---:|---:|---:|---:|
| V unit | 366,629 | 59,006 | 244 | 78,564 | +57 | 237,688 | 348,281 |
| Fetch scheduler | 156,818 | 35,528 | 72 | 36,589 | −924 | 75,321 | 92,458 |
| Lane array | 257,544 | 23,417 | 0 | 31,652 | +79 | 97,624 | 117,697 |
| Scoreboard | 23,300 | 5,201 | 64 | 17,715 | +542 | 23,960 | 72,731 |
| Writeback | 106,460 | 18,978 | 8 | 15,489 | +91 | 19,673 | 20,655 |
| Threshold | 73,248 | 10,725 | 12 | 9,240 | +127 | 82,560 | 71,001 |
| Query loader | 69,524 | 16,884 | 0 | 9,017 | +434 | 132,000 | 68,688 |
| Top level, append unit and glue | 25,402 | 7,364 | 8 | 5,498 | −88 | 10,081 | 6,355 |
| Command processor | 37,050 | 8,126 | 11 | 5,492 | −41 | 11,751 | 7,142 |
| Translator | 36,791 | 4,677 | 0 | 4,154 | +138 | 5,753 | 5,077 |
| Softmax | 24,217 | 3,688 | 0 | 3,057 | +338 | 15,772 | 13,027 |
| Whole small build | 1,176,983 | 193,594 | 419 | 216,466 | −924 | 712,183 | 823,111 |

Area includes the register-file macros. Cluster units appear four times in
the large build, and the figures are their sums. `make synth-units` prints
the table of the last small-build run. The scheduling rules of the fetch
window took the fetch scheduler from 23,408 registers and 28,651 um2 to
35,528 registers and 36,589 um2 (128 burst records and run-table entries
per port, the read lists per AXI ID and the lanes' sure bits).

### Layout per unit

The small build has about 1.1 million cells, so `make pnr` lays it out unit
by unit. Each unit named in `PNR_UNITS` is synthesized as its own top, where
an interface port becomes one port per member of its modport (`job.start`).
The router then takes that netlist through the stock OpenROAD flow scripts
on asap7, from floorplan to the final report, at 2,604 ps with the WC and BC
corners. Every unit uses the same layout settings, `pnr/config.mk`, and the
same port budget, `syn/bsk_unit.sdc`, followed by its own feed-through
budget in `syn/units/<unit>.sdc`. Finally the equivalence checker proves
the routed netlist equal to the unit's RTL.

A register-side port has 40% of the period inside the unit and 60%
outside, so a path between registers of two units uses at most 80% of the
period across their border. A path from an input straight to an output
takes its share from the 60% outside, and the unit's fragment gives its
ports the shares of the chain they belong to (for example 40% in, 20%
through, 40% out). Synthesis lists every feed-through of a unit in
`synth/through.txt`, and one that the fragment does not name keeps 60%
outside on both ports and fails the layout. Paths between a port and a
register are timed on a virtual clock aligned with the unit's clock tree,
and feed-throughs on one without latency. The reset input has 40% of the
period outside, a quarter for the system's reset synchronizer and 15% for
its distribution in the top level. The reset term of a valid or ready
output is the only exception (`set_false_path` from `rst_n` to those
outputs, with its reason in the file). Minimum delays are 0 ps on inputs
and 70 ps on register outputs. Setup uncertainty is 50 ps and hold
uncertainty 10 ps.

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
with the same boxes. The query loader has 20,282 ports and is not a layout
unit of its own. It is laid out together with the lane array as
`bsk_lane_core`, which keeps the query rows and margin tables between the
two inside and has 9,176 ports.

`make pnr-large-<unit> equiv-large-<unit>`, the same as `make pnr-<unit>
equiv-<unit> PNR_BUILD=large`, lays out a unit with the parameters that the
top gives it in the large build, under `build/pnr_large`. Every unit of the
large build has parameters apart from the small build's, so
`PNR_LARGE_UNITS` in the Makefile lists all ten, each with its parameters.
The V unit's `CLUSTER` parameter changes no logic, so one layout stands for
the four clusters. A unit synthesized as the top gives its interface ports
the interface's default parameters, so the large build's layouts read
copies of the five interfaces with a `GROUP` parameter, in which that
default is 16.

`pnr/results.py` collects the figures into `results.txt`. The target fails
on a missing figure, an open net, a router DRC violation, negative slack at
either corner or an equivalence result other than a pass. The following
table gives the latest layout of each small-build unit under the present
budget, each by `make pnr-<unit> equiv-<unit>`, with slacks in ps. Cells
count the synthesized netlist and then the routed one without fill cells,
and the minutes and peak memory are those of the router with the threads
given. The RTL column names the commit whose RTL and constraints the
layout took. Every unit is laid out on its final RTL. The command
processor's source has changed since its layouts in one comment only.

| Unit | RTL commit | Cells | Routed cells | Open nets | DRC | WNS WC | WHS WC | WNS BC | WHS BC | Equivalence | Threads | Minutes | Peak GiB |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---|---:|---:|---:|
| Translator (`bsk_bt_xlate`) | 0c30cca | 42,980 | 52,588 | 0 | 0 | 164.8 | 21.0 | 354.3 | 20.7 | pass | 2 | 1.6 | 0.9 |
| Softmax (`bsk_softmax`) | 20c54bd | 26,728 | 32,098 | 0 | 0 | 315.0 | 37.3 | 396.0 | 17.5 | pass | 2 | 1.6 | 0.6 |
| Command processor (`bsk_cmd_proc`) | 6344265 | 39,807 | 57,935 | 0 | 0 | 229.4 | 34.3 | 257.9 | 14.5 | pass | 2 | 1.7 | 0.9 |
| Scoreboard (`bsk_scoreboard`) | 20c54bd | 36,046 | 82,295 | 0 | 0 | 25.2 | 21.6 | 392.2 | 19.1 | pass | 2 | 5.1 | 1.5 |
| Threshold (`bsk_threshold`) | 20c54bd | 84,885 | 106,126 | 0 | 0 | 462.0 | 40.1 | 635.6 | 18.7 | pass | 2 | 2.6 | 1.5 |
| V unit (`bsk_v_unit`) | 20c54bd | 387,945 | 503,132 | 0 | 0 | 81.8 | 38.3 | 324.0 | 10.2 | pass | 2 | 12.4 | 6.1 |
| Writeback (`bsk_writeback`) | f7b69a5 | 116,426 | 145,279 | 0 | 0 | 256.5 | 46.1 | 390.2 | 12.3 | pass | 3 | 2.0 | 1.8 |
| Query loader and lane array (`bsk_lane_core`) | 20c54bd | 365,024 | 464,941 | 0 | 0 | 91.8 | 10.7 | 334.9 | 17.4 | pass | 2 | 9.9 | 5.2 |
| Glue and append unit (`bsk_attn_glue`) | ed198c0 | 26,978 | 38,761 | 0 | 0 | 68.0 | 27.1 | 141.0 | 19.9 | pass | 2 | 1.8 | 0.7 |
| Fetch scheduler (`bsk_fetch_sched`) | 38ec282 | 157,499 | 225,763 | 0 | 0 | 43.7 | 18.6 | 260.6 | 12.7 | pass | 2 | 6.8 | 3.0 |

The writeback's first layout under this budget missed setup by 175.8 ps
at WC, on the path from the cluster's stop to the done link, which its
fragment did not yet name as a feed-through. The row gives the second
layout. The fetch scheduler's least setup slack at WC is that of the
feed-through from `vrun.req_sectors` to `vrun.req_ready`. Its layout is
the only one of this table that ran with the second hold repair of
`pnr/hold_repair.tcl`, which starts where hold still misses its margin
after the flow's own repair. The other units were laid out before it was
added. Where a unit's
reference holds x, the equivalence check lets the netlist give any value
there, except for the command processor and the glue unit (`PNR_X_FREE`
in the Makefile).

The following table gives the large-build layouts under the present
budget, each by `make pnr-large-<unit> equiv-large-<unit>`. The RTL column
names the commit whose RTL and constraints the layout took, and every unit
is laid out on its final RTL. Nine units meet every criterion. The fetch
scheduler misses setup at WC by 119.3 ps in the reorder buffers of its two
read ports (Known Issues, section 2).

| Unit | Parameters | RTL commit | Cells | Macros | Routed cells | Open nets | DRC | WNS WC | WHS WC | WNS BC | WHS BC | Equivalence | Threads | Minutes | Peak GiB |
|---|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---:|---:|---:|
| Translator (`bsk_bt_xlate`) | `CLUSTERS=4 RD_PORTS=2` | 0c30cca | 52,099 | 0 | 65,046 | 0 | 0 | 64.3 | 29.3 | 335.8 | 20.0 | pass | 2 | 2.0 | 1.0 |
| Softmax (`bsk_softmax`) | `GROUP=16` | 07b4288 | 29,358 | 0 | 36,800 | 0 | 0 | 183.8 | 32.2 | 337.0 | 18.8 | pass | 3 | 1.0 | 0.6 |
| Command processor (`bsk_cmd_proc`) | `CLUSTERS=4 RD_PORTS=2 BUILD=1` | 07b4288 | 52,121 | 12 | 79,592 | 0 | 0 | 210.1 | 40.9 | 250.1 | 17.6 | pass | 3 | 1.6 | 1.2 |
| Scoreboard (`bsk_scoreboard`) | `GROUP=16` | c81071d | 44,682 | 64 | 106,595 | 0 | 0 | 85.6 | 7.9 | 421.6 | 5.7 | pass | 2 | 4.6 | 1.6 |
| Threshold (`bsk_threshold`) | `GROUP=16` | 07b4288 | 156,964 | 24 | 244,118 | 0 | 0 | 353.7 | 18.2 | 530.6 | 15.7 | pass | 3 | 6.2 | 3.0 |
| V unit (`bsk_v_unit`) | `GROUP=16` | 07b4288 | 429,760 | 268 | 575,906 | 0 | 0 | 41.9 | 37.9 | 280.5 | 4.1 | pass | 3 | 15.7 | 6.7 |
| Writeback (`bsk_writeback`) | `CLUSTERS=4 WRITE_IDS=15` | 07b4288 | 117,442 | 8 | 156,129 | 0 | 0 | 158.1 | 43.5 | 327.4 | 9.5 | pass | 3 | 3.5 | 2.0 |
| Query loader and lane array (`bsk_lane_core`) | `GROUP=16` | 07b4288 | 389,851 | 0 | 532,346 | 0 | 0 | 78.4 | 12.3 | 338.5 | 18.7 | pass | 3 | 10.6 | 6.5 |
| Glue and append unit (`bsk_attn_glue`) | `BUILD=1` | c81071d | 35,761 | 8 | 97,565 | 0 | 0 | 42.2 | 32.7 | 130.0 | 20.6 | pass | 2 | 2.6 | 1.2 |
| Fetch scheduler (`bsk_fetch_sched`) | `CLUSTERS=4 RD_PORTS=2 GROUP=16` | 38ec282 | 500,980 | 216 | 905,301 | 0 | 0 | −119.3 | 9.4 | 138.3 | 6.4 | pass | 4 | 52 | 9.5 |

The scoreboard's first layout on 07b4288 and the glue unit's first on
b295abf missed hold (−76.6 and −118.8 ps at WC) after the flow's hold
repair stopped at its cap of a fifth of the instances, on paths from
ports into registers. The rows give their second layouts, after which a
second repair with a higher cap runs where hold still misses
(`pnr/hold_repair.tcl`). The units laid out earlier met hold without it.
The glue's first layout also missed setup by 680.2 ps on the merge of the
four clusters' value stalls, which its fragment did not yet budget. The
equivalence references of the large translator and fetch scheduler report
x, so their checks ran with the x allowance. The translator's comes from a
read of `share_next` indexed by the install owner, whose three bits can
name more than the five owners, and the fetch scheduler's source was not
traced. The other eight ran without it. A run took 1.5 minutes (softmax) to 20 minutes
(V unit, glue unit) from synthesis to the end of the equivalence check on
the shared machine, and the fetch scheduler's layout about 52 minutes.

The RTL is about 18,000 lines of SystemVerilog and the testbenches, checkers,
harnesses and models about 33,800 lines.
