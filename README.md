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
make lint test elab mutants coverage
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level testbenches in the simulator on both builds, judged against the known issues; the top-level cases of a build share one simulator build per seed |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make perf` | the bandwidth cases of the test plan (outside CI) |
| `make top-NAME` | one top-level case; a name ending in `_large` runs on the large build |
| `make reconfig` | drain times of quiesce, abort and invalidate, and the other queues against a calm rerun (outside CI) |
| `make synth` | synthesis and slow-corner timing of the small build at 2.604 ns, with cells, registers and area per unit (outside CI) |
| `make synth-large` | the same for the large build (outside CI) |
| `make synth-units` | prints the unit table of the last small-build run, running it first if the sources changed |
| `make gls` | the small-build netlist of `make synth` from X without timing: control outputs known after reset, and one top-level case (outside CI) |
| `make pnr` | synthesis, place and route at two corners, and the equivalence check of the routed netlist, for each unit of the small build (outside CI) |
| `make model` | Murphi models of the translation and append ordering (outside CI) |
| `make coverage` | Verilator line, branch and cover-point coverage over the unit benches and the small-build cases of the test plan's cover-point table, with a 90% floor on line and branch coverage |
| `make coverage-full` | the same over every small-build case (outside CI) |
| `make formal` | SymbiYosys proofs at small sizes (outside CI, because its tasks take longer than the CI budget, see `formal/README.rst`) |
| `make mutants` | one-line RTL mutants of the units that have joined, each test first run on the unchanged RTL |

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
| Whole run, packages included | 41.8 | 114 | 84.6 | 112 |

The 2-core run was made before seven error cases joined the coverage set,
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
| Key-phase read port data ratio, 4,096 tokens, group 8, H = 128, 200-cycle memory, grouped decode profile | at least 90% | `make perf` | 73.9%, missed |
| The same, scattered-survivor profile | at least 90% | `make perf` | 90.6% with seed 1; 88.8% with seed 2 on the fetch scheduler's branch, so listed as missed (see known issues) |
| The same, offset at its maximum (paced by the MACs) | reported beside | `make perf` | 73.6% |
| The two profiles without discarded lookahead beats | reported beside | `make perf` | 67.0% (grouped), 80.6% (scattered) |
| The same two profiles in the schedule model, with and without discarded lookahead beats | reported beside | `make sched-model` | 79.5% and 71.9% (grouped), 89.3% and 79.9% (scattered) |
| Block counters KEY_CYCLES and KEY_BEATS against the bus | equal | `make perf` | equal on all three cases |
| Large build, KEY_CYCLES and KEY_BEATS of both ports against the bus, two clusters on each port | equal | `make test`, `make perf` | equal |
| Large build, KEY_DATA_BEATS and VALUE_BEATS against the bus | every beat | `make test` | equal (`top_bus_counters_large`) |
| Large build, key-phase data ratio of each port, four 4,096-token gqa jobs with a group of 16 | reported beside | `make perf` | 17.6% and 21.0% |
| Cluster fence done after the stopped job's last read beat | within 1,000 cycles | `make test` | 9 to 17 cycles |
| Scores and survivor sets against the bit-exact model | exact | `make test` | exact on every top-level case |
| Outputs against the bit-exact model | within 1 BF16 ulp | `make test` | 1,632,512 elements over the 348 seeded runs of every top-level case of both builds, all bit-exact |
| Outputs against float64 dense attention | within the analytic bound | `make test` | all within the bound of `doc/test_plan.rst` |
| RTL line and branch coverage in Verilator over the unit benches and the CI set of top-level cases | 90% | `make coverage` | 98.7% line, 99.2% branch, every one of the 45 cover points of the test plan, 70 of 77 cover points in all (the 7 missed belong to formal harnesses run in simulation, see known issues) |
| The same over every small-build case | 90% | `make coverage-full` | not run on this release; the last full run gave 98.9% line, 99.3% branch, 70 of 77 cover points (the 7 missed belong to formal harnesses run in simulation, see known issues) |
| `.ci/run` on 8 cores, clean clone, empty HOME | under 45 min | `.ci/run` | 41.8 min on a shared machine |
| `.ci/run` on 2 cores (`taskset -c 0,1`) | under 100 min | `.ci/run` | 84.6 min on a shared machine, one commit before the coverage set was completed |
| Quiesce, abort and invalidate, from the last affected read or append write response to done, worst over 13 cases | within 1,000 cycles | `make reconfig` | quiesce 85, abort 167, invalidate 452 cycles |
| Other queues' output rows and completion records against the run without the disturbance | bit-identical | `make reconfig` | identical in 7 runs of 3 cases |
| Fetch completeness proof, H = 4, 4-bit keys, 8 tokens | proved | `make formal` | not proved: at 1 stream, 2 read IDs, 16 reorder beats and 2 data bits, five of the six induction groups pass (tasks `small_ids`, `small_windows`, `small_stages`, `small_watch`, `small_progress`), and `small_entries` stayed undecided after 50 minutes; with two streams four groups pass and two were not run (see known issues) |
| Pruning soundness proof, same sizes | proved | `make formal` | proved by lemmas: lane bounds and prune decisions, lower-bound maximum, threshold bound and query loader by 1-induction, margin by pdr |
| No job sees a mix of old and new settings | proved | `make formal` | proved by 1-induction with 2 clusters and 2 queues, and with 4 clusters and 8 queues |
| A quiesce finishes within a bound | proved | `make formal` | proved by pdr on queue control and dispatch with 2 clusters and 2 queues, and with 2 clusters and 8 queues: done within 7 cycles of the last wait on the environment (descriptor read, cluster idle after the stop); a record waiting on the write channel is no longer a wait. An abort of the same queue (which may also wait on the record slot) and a cluster fence are proved to the same bound; the invalidate drain is not bounded (see known issues) |
| Append entry registered at its header and held while its writes are unanswered, two table slots | proved | `make formal` | passes, bounded at depth 40 |
| Invalidate proof: no read uses a translation after its invalidate, one port, two lines, two fills | proved | `make formal` | passes, bounded at depth 14; the pdr task was stopped undecided after 42 minutes (see known issues) |
| Mutants of every unit, drawn once | all killed or accounted for | `make mutants` | 56 rows: 55 killed, 1 waived with its reason (30 drawn first, 26 added with the append unit, the translator bench, the rounding and reduction tests, the slot gate test, a draw over the split writeback and the header hold) |
| Small build, slow corner, 2.604 ns | no negative slack | `make synth` | layout estimate of the synthesis tool: met with 299 ps to spare (2,305 ps). The static report before placement still shows negative slack in seven units and in the append unit at the top level (table below and `doc/known_issues.rst`). Not signed off as a whole: `make pnr` lays out and times each unit alone (see Layout per unit) |
| Small-build netlist started from X, control outputs after reset | every one known | `make gls` | known from the first cycle after reset; the same check without reset fails as it must. 7 s, 1.7 GiB |
| Small-build netlist, one top-level case against the model, no timing | passes | `make gls` | top_main_offset_max passes, 1,024 elements bit-exact and the record equal, 8,940 cycles in 1 min 31 s, 2.4 GiB. Survivors are not compared on the netlist |
| Small build size | | `make synth` | 1,122,129 cells, 170,942 registers, 311 register-file macros, 187,793 um2 |
| Large build, slow corner, 2.604 ns | no negative slack | `make synth-large` | layout estimate: missed by 230 ps (2,834 ps), latest path from the dispatch's stop register of a cluster into that cluster's lane array. Missed |
| Large build size | | `make synth-large` | 4,046,691 cells, 678,350 registers, 1,224 register-file macros, 704,269 um2 |
| Peak memory of synthesis | | `make synth`, `make synth-large` | 3.8 GiB (small, two threads, 34 min on a loaded machine), 3.6 GiB (large, two threads, 31 min) |

### Size per unit

The following table gives registers, area and the worst slack of the static
report before placement per unit, with the unit borders kept in synthesis.
The small-build columns are from the last run of `make synth`, on this
release's RTL before the queue-count and data-width parameters, which were
added with the old values as defaults. The large-build columns are from
the last run of `make synth-large`, on this release's RTL. At the start of
this release's storage and fan-out changes `make synth` gave the small
build 1,186,480 cells, 177,034 registers and 192,836 um2.

| Unit | Small registers | Small area um2 | Small worst slack ps | Large registers | Large area um2 |
|---|---:|---:|---:|---:|---:|
| V unit | 55,886 | 69,358 | −288 | 226,144 | 286,994 |
| Lane array | 23,293 | 34,788 | −82 | 97,300 | 117,998 |
| Fetch scheduler | 20,106 | 20,628 | −416 | 62,906 | 66,342 |
| Writeback | 17,088 | 15,635 | −141 | 17,137 | 15,601 |
| Scoreboard | 5,177 | 11,670 | −500 | 23,864 | 48,251 |
| Threshold | 10,082 | 9,527 | 167 | 80,360 | 71,349 |
| Query loader | 16,884 | 9,179 | 31 | 132,000 | 69,220 |
| Top level, append unit and glue | 7,355 | 5,938 | −212 | 7,364 | 5,764 |
| Command processor | 7,592 | 5,302 | −655 | 10,869 | 6,723 |
| Softmax | 3,688 | 3,131 | 114 | 15,772 | 12,925 |
| Translator | 3,791 | 2,638 | −93 | 4,634 | 3,103 |

Area includes the register-file macros. Cluster units appear four times in
the large build, and the figures are their sums. `make synth-units` prints
the table of the last small-build run.

### Layout per unit

The small build has about 960,000 cells, so `make pnr` lays it out unit by
unit. Each unit named in `PNR_UNITS` is synthesized as its own top, where an
interface port becomes one port per member of its modport (`job.start`). The
router then takes that netlist through the stock OpenROAD flow scripts on
asap7, from floorplan to the final report, at 2,604 ps with the WC and BC
corners. Every unit uses the same layout settings, `pnr/config.mk`, and the
same constraints, `syn/bsk_unit.sdc`. The constraints keep the block's clock
and give every port separate minimum and maximum delays on a virtual clock
that follows the unit's clock tree (maximum 40% of the period on each side of
a border, minimum 50 ps). Units that hold register-file macros get the
platform's fakeregfile views, and after macro placement each macro is moved
by under half a pitch so that an M5 track lies on the outer edge of its pin
column (`pnr/macro_align.tcl`). A via on a track through the middle of a
pin reaches past the pin into the spacing of the macro's own M4 shapes. The
`fakeregfile_128x64` abstract is used as a copy whose M4 supply straps keep
72 nm from the pins (`pnr/macro_lef.py`, see the known issues). The effect
of the alignment alone has not been measured. Finally the equivalence
checker proves the routed netlist equal to the unit's RTL.

`pnr/results.py` collects the figures below into `build/pnr/results.txt`.
The target fails on a missing figure, an open net, a router DRC violation,
negative slack at either corner or an equivalence result other than a pass.
Slacks are in ps, cells count the synthesized netlist and then the routed one
without fill cells, and the run time and peak memory are those of the router
with three threads.

The following table gives the figures of the last run of each unit.

| Unit | Cells | Macros | Routed cells | Open nets | DRC | WNS WC | WHS WC | WNS BC | WHS BC | Equivalence | Minutes | Peak GiB |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---:|---:|
| Translator (`bsk_bt_xlate`) | 20,668 | 0 | 33,186 | 0 | 0 | 73.6 | 19.3 | 241.8 | 16.3 | pass | 3.5 | 0.6 |
| Softmax (`bsk_softmax`) | 27,054 | 0 | 39,090 | 0 | 0 | 243.6 | 28.7 | 322.8 | 17.2 | pass | 3.9 | 0.6 |
| Command processor (`bsk_cmd_proc`) | 35,591 | 12 | 71,738 | 0 | 0 | 61.0 | 40.6 | 207.1 | 16.9 | pass | 2.7 | 0.9 |
| Scoreboard (`bsk_scoreboard`) | 26,463 | 32 | routing did not converge | | | | | | | not run | | |
| Query loader (`bsk_query_loader`) | 81,974 | 0 | global route congested | | | | | | | not run | | |
| Threshold (`bsk_threshold`) | 118,250 | 0 | 169,234 | 0 | 0 | 667.1 | 20.2 | 996.1 | 15.6 | pass | 9.5 | 2.0 |
| Writeback (`bsk_writeback`) | 112,746 | 8 | 175,709 | 0 | 0 | 77.7 | 45.4 | 187.0 | 6.7 | pass | 5.3 | 2.0 |
| Lane array (`bsk_lane_array`) | 249,337 | 0 | 369,851 | 0 | 0 | 74.6 | 40.0 | 198.7 | 15.2 | pass | 15.4 | 4.1 |
| Fetch scheduler (`bsk_fetch_sched`) | 83,600 | 36 | routing did not converge | | 3,809 | | | | | not run | 11.3 | 2.3 |
| V unit (`bsk_v_unit`) | 338,403 | 204 | 519,753 | 0 | 0 | 70.5 | 24.0 | 138.7 | −1.8 | pass | 20.4 | 5.7 |

The fetch scheduler's row is the better of its two layouts, and its DRC
figure is the count that the router left. The V unit, the writeback and the
command processor were laid out with the macro alignment and the abstract
copies of `pnr/macro_lef.py`, and the scoreboard and fetch scheduler before
either. Paths that cross a unit border and the glue of the
block's top are not timed by this table. `doc/known_issues.rst` lists these
and the other gaps of `make pnr`.

The RTL is about 18,000 lines of SystemVerilog and the testbenches, checkers,
harnesses and models about 33,800 lines.
