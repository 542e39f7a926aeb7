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
  reciprocal normalization and BF16 round to nearest even.
- Eight submission and completion rings with weighted round robin, fault
  ring, shadow settings and performance counters.

The datasheet is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst`, the test
plan `doc/test_plan.rst` and the open items `doc/known_issues.rst`. The C
register header is `sw/bsk_regs.h`.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level testbenches in the simulator on both builds, judged against the known issues |
| `make elab` | synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make perf` | the bandwidth cases of the test plan (outside CI) |
| `make top-NAME` | one top-level case; a name ending in `_large` runs on the large build |
| `make reconfig` | drain times of quiesce, abort and invalidate, and the other queues against a calm rerun (outside CI) |
| `make synth` | synthesis and slow-corner timing of the small build at 2.604 ns |
| `make model` | Murphi models of the translation and append ordering (outside CI) |
| `make coverage` | Verilator line, branch and cover-point coverage over the same runs (outside CI for now) |
| `make formal` | SymbiYosys proofs at small sizes (outside CI while the soundness proof is undecided) |
| `make mutants` | one-line RTL mutants of the units that have joined |

The simulator, synthesis, router and equivalence tools, their versions and
the step each runs are listed in `tools/README.rst`. The Python reference
model needs NumPy and ml_dtypes from PyPI.

## Measured results

Every figure below names the make target that measured it. The requirements'
targets are listed unchanged; misses and unbuilt features are in
`doc/known_issues.rst`.

| Figure | Target | Measured by | Result |
|---|---|---|---|
| Key-phase read port data ratio, 4,096 tokens, group 8, H = 128, 200-cycle memory, grouped decode profile | at least 90% | `make perf` | 78.9%, missed |
| The same, scattered-survivor profile | at least 90% | `make perf` | 91.9% |
| The same, offset at its maximum (paced by the MACs) | reported beside | `make perf` | 73.7% |
| The two profiles without discarded lookahead beats | reported beside | `make perf` | 75.0% (grouped), 82.1% (scattered) |
| The same two profiles in the schedule model, with and without discarded lookahead beats | reported beside | `make sched-model` | 79.5% and 71.9% (grouped), 89.3% and 79.9% (scattered) |
| Block counters KEY_CYCLES and KEY_BEATS against the bus | equal | `make perf` | equal on all three cases |
| Large build, KEY_CYCLES and KEY_BEATS of both ports against the bus, two clusters on each port | equal | `make test`, `make perf` | equal |
| Large build, KEY_DATA_BEATS and VALUE_BEATS against the bus | every beat | `make test` | low by 23% and 10%, missed (see known issues) |
| Large build, key-phase data ratio of each port, four 4,096-token gqa jobs with a group of 16 | reported beside | `make perf` | 18.5% and 22.2% |
| Cluster fence done after the stopped job's last read beat | within 1,000 cycles | `make test` | 14 cycles |
| Scores and survivor sets against the bit-exact model | exact | `make test` | exact on every top-level case |
| Outputs against the bit-exact model | within 1 BF16 ulp | `make top-top_rounding_ties top-top_main_offset_max top-top_dr3_float64 top-top_long_context_weights top-top_extremes` | 10,752 elements, all exact (none at 1 ulp) |
| Outputs against float64 dense attention | within the analytic bound | `make test` | all within the bound of `doc/test_plan.rst` |
| RTL line and branch coverage in Verilator over the unit and top-level runs | 90% (later floor) | `make coverage` | 98.9% line, 99.2% branch, 67 of 71 cover points |
| Fetch completeness proof, H = 4, 4-bit keys, 8 tokens | proved | `make formal` | passes, bounded at depth 14 |
| Pruning soundness proof, same sizes | proved | `make formal` | undecided, so failed (see known issues) |
| Append entry registered at its header and held while its writes are unanswered, two table slots | proved | `make formal` | passes, bounded at depth 40 |
| Invalidate proof: no read uses a translation after its invalidate, one port, two lines, two fills | proved | `make formal` | passes, bounded at depth 14 |
| Mutants of every unit, drawn once | all killed or accounted for | `make mutants` | 30 of 30 killed |
| Small build, slow corner, 2.604 ns | no negative slack | `make synth` | layout estimate of the synthesis tool 2,372 ps; the static report before placement still shows high-fanout nets that are buffered only at placement. Not signed off: `make pnr` has not been run |
| Small build size | | `make synth` | 1.22 million cells, 211,329 registers, 122 register-file macros, 191,493 um2 |

The RTL is about 13,100 lines of SystemVerilog and the testbenches, checkers
and models about 14,100 lines.
