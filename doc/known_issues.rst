.. known_issues.rst : open items of this release

Known Issues
============

Every item below is a missed target, a feature or check not yet done, a test
that fails, or a weakness found by a probe or by reasoning. ``make test``
reads this list: a test named here in double back-quotes may fail without
failing the suite. Such tests are listed in section 3.

1. Not Done
-----------

- ``make pnr`` lays out the small build unit by unit, and the large build is
  not laid out. In this release every unit but the fetch scheduler was laid
  out on the 64-word tiles, the query loader and lane array together as
  ``bsk_lane_core``, and with them the glue unit ``bsk_attn_glue`` (the
  block's own logic and the append unit). The fetch scheduler was not laid
  out, because its RTL was being changed. The lane core was laid out on
  the RTL of commit c6ddaf3, the command processor and the glue unit on that
  of commit 4e21534, and the other units on the RTL of the release before
  the timing changes of the other units, and none of those has been
  repeated on the later RTL. The whole
  not laid out. In this release every unit was laid out on the 64-word
  tiles, the query loader and lane array together as ``bsk_lane_core``,
  and with them the glue unit ``bsk_attn_glue`` (the block's own logic and
  the append unit). The fetch scheduler was laid out on the RTL of commits
  c9e9038 and 9fdb87c and misses setup at WC (section 2). The lane core and
  the glue unit were laid out on the RTL of commits c6ddaf3 and 9f170b2,
  and the other units on the RTL of the release before the timing changes
  of the other units, and none of those has been repeated on the later
  RTL. The whole
- ``make pnr`` lays out the small build unit by unit. The softmax, the
  scoreboard and the lane core (the query loader and lane array as
  ``bsk_lane_core``) were laid out again on this release's RTL of those
  units (commit 610ff3e), and the translator on commit e22a9fa, which
  registers the oldest fill's fields. The command processor, threshold
  unit, V unit and writeback keep their layouts on the RTL of commit
  342236f, and the glue unit ``bsk_attn_glue`` its layout on commit
  9f170b2. None of these five has been repeated on the later RTL. The fetch
  scheduler was not laid out, because its RTL was being changed. The whole
  ``make pnr`` target, which lays out every unit in one run, has not been
  run. A path that crosses a unit border is timed in layout only against
  the port budget of ``syn/bsk_unit.sdc`` (40% of the period on each side, a
  quarter for the reset), and across the whole block only by the estimate
  of ``make synth``.
- The large build is laid out unit by unit by ``make pnr-large-<unit>
  equiv-large-<unit>``. Every unit of the large build has parameters apart
  from the small build's, and of the ten only the translator, the softmax
  and the scoreboard were laid out, on commit e22a9fa. The lane core was
  not laid out, because its small-build layout took 72.9 minutes on this
  machine and a large-build cluster's lane core holds about 57,400
  registers against 40,300, which left no time for it. The command
  processor, threshold unit, V unit, writeback, fetch scheduler and glue
  unit were not laid out, because their RTL was being changed. The whole
  ``make pnr-large`` target has not been run, and ``make
  pnr-large-results`` fails on the units without a figure.
- In the large build a job that reads its block table in token order reads
  a line more than once, because its share of three quarter-line slots
  holds less than a line. The datasheet first gave two reads as the most,
  and the translator bench checked that, until the bench's coverage run in
  ``make coverage`` (seed 1, a different random stream from the simulator's
  run of the same seed) read line 1 of cluster 1 three times. The bench now
  allows three reads in the large build. That figure is what the bench has
  seen, and no bound has been derived from the share rules.
- ``.ci/run`` with ``make formal`` took 40.7 minutes on 8 cores, but it was
  not timed on 2 cores. On 2 cores the run without ``make formal`` took
  84.6 minutes, and the formal set takes about 17 CPU minutes, so the whole
  run may come close to the 100 minutes allowed there.
- The gate-level runs (``make gls``, ``make gls-large``) take the
  synthesized netlists of both builds without timing, with the reset check
  and one top-level case each. The survivor monitor cannot be bound in the
  netlist, so survivors and scores are not compared there. The routed
  netlists of ``make pnr`` have not been simulated.
- The synthesis and gate-level figures of this release, and the layouts of
  the units other than the softmax, scoreboard, lane core and translator,
  were taken on the RTL before the value bursts used the kept translations
  and before the fill ahead moved to the second quarter of a line.
  ``.ci/run`` passed on the RTL before the translator's registered fill
  fields (commit e22a9fa) and has not been run since. On that commit
  ``make lint``, ``make unit-bt_xlate``, ``make unit-fetch_sched`` and
  ``make top-NAME`` for the cases top_inv_range_random,
  top_inv_then_append, top_append_xlate_faults, top_inv_back_to_back,
  top_append_race, top_entry_invalid and top_stress_inv_append_reads_large
  passed, and so did the four invalidate tasks of ``make formal`` (bmc,
  cover, drain and drain_cover), run one at a time by its task script. The
  rest of ``make test`` and ``make formal`` was not run on it.
- The gate-level and layout figures of this release were taken on the RTL
  before the value bursts used the kept translations and before the fill
  ahead moved to the second quarter of a line. ``.ci/run`` passed on that
  final RTL. The timing round of the V unit, the writeback and the threshold
  unit that followed (commits ebc2709 to 284e82e) was measured by ``make
  synth`` on 284e82e and by ``make synth-large`` on ebc2709 only. On its
  RTL the unit benches of the three units, the threshold unit's harness
  bench and proof, and nine top-level cases (six small, three large)
  passed, and ``make gls`` was run on the new small-build netlist, but
  ``make test``, ``make mutants``, ``make coverage``, ``make gls-large``
  and the layouts (``make pnr-bsk_threshold``, ``make pnr-bsk_writeback``,
  ``make pnr-bsk_v_unit``) were not run on it.
- Queue control now takes the fetch outcome by the queue's own Q_FETCH
  state, and the dispatch's entered flag and the append unit's releases were
  rewritten for timing. The settings, quiesce and append tasks of ``make
  formal`` pass on this RTL. The command processor's checker asserts in
  simulation that the queue of every fetch outcome is the only queue in
  Q_FETCH.
- The quiesce, abort and fence bounds (``make formal``, tasks of
  ``quiesce.sby``) hold for queue control and dispatch only, with the
  descriptor fetch, arbiter and record writer replaced by assumptions. The
  simulation checker of the command processor holds all three bounds. Its
  abort and fence assertions are new in this release and were run only with
  ``make unit-cmd_proc``, ``make top-top_quiesce_abort`` and ``make
  top-top_fence_park``.
- The invalidate drain bound (``make formal``, the drain ends at most one
  cycle after its last wait on memory, the clients or the fault sink) is
  proved for every reachable state by 3-induction, but only at the sizes of
  the harness: one cluster, two cache lines, two fills in flight and 32
  table entries. The simulation checker of the translator holds it at the
  product sizes (``a_drain_bound``), which was run only with ``make
  unit-bt_xlate`` and ``make top-top_inv_back_to_back``.
- Fetch completeness (``make formal-long``, tasks of ``fetch_complete.sby``)
  is proved only at 1 stream, 2 read IDs, 16 reorder beats and 2 data bits,
  by 1-induction split into five group tasks and sixteen entry tasks. AR
  issue, the reorder buffer and the beat router have not changed since
  those tasks were run. The harness builds AR issue with one issue lane and
  no fill reserve, so the key and value lanes of a stream and the reorder
  beats kept for fills are not in the proof. At 2 streams and 32 beats it is
  not proved: the ``ids``, ``windows``, ``stages`` and ``progress`` groups
  pass on this release's RTL, but the watch group was stopped undecided
  after 32 minutes and the 32 entry tasks were not run.
  ``fetch_complete:large_watch`` and ``fetch_complete:small_bmc`` may stop
  undecided at their limits in ``make formal-long``, and ``large_bmc`` was
  never run. The fetch RTL of the branches now in work was run only with
  four of the small group tasks, on a scratch merge.
  by 1-induction split into five group tasks and sixteen entry tasks
  (``small_entry0`` to ``small_entry15``). It was proved on the RTL of this
  release, before the per-stream reorder reservation of the reorder buffer
  and AR issue, and must be run again on the RTL that carries that change
  and the reorder buffer's registered slot lookup. Its simulation bench
  (``make unit-fetch_complete_fv``) passes on that RTL.
  At 2 streams and 32 beats it is not proved: ``large_watch`` and the
  tasks ``large_entry0`` to ``large_entry31`` were never run, and the other
  four groups passed only in an earlier round on earlier RTL. ``small_bmc``
  found no failure in steps 0 to 14 in an earlier round and was not run
  again, and ``large_bmc`` was never run. ``fetch_complete:small_bmc`` is
  expected to stop undecided at its limit in ``make formal-long``.
- Pruning soundness is proved by lemmas. The scoreboard's final filter
  lemma (``make formal-long``, task ``soundness:filter``) is checked by BMC
  to 16 cycles only, at 4 slots and for one watched lane.
  The query loader's lemma covers any sequence of jobs, stops and read
  errors, but only one row beat at head dimension 128.
- The append and invalidate proofs are unbounded (task ``induction`` of
  ``append.sby`` and of ``invalidate.sby``, k-induction with invariants)
  only at the sizes of their harnesses: two table slots for the append unit,
  where the product has 8, and one cluster, two cache lines, two fills and
  32 table entries for the translator. The invalidate BMC task is in the
  long set, because it stopped at its 20-minute limit in step 13 in this
  round on the shared machine. ``invalidate:bmc`` may stop undecided at its
  one-hour limit in ``make formal-long``.
- The append proof (``append:prove``, ``append:deep``) and the invalidate
  proof (``invalidate:bmc``) pass bounded at depths 24, 40 and 14, and
  neither is proved unbounded. The unbounded tasks ``append:pdr``,
  ``append:pdr_header`` and ``invalidate:pdr`` were ended undecided after 59,
  32 and 42 minutes, in frames 28, 29 and 10, in an earlier round, and were
  not run again. No strengthening invariants were written for either
  harness. They are expected to stop undecided at their one-hour limit in
  ``make formal-long``.
- The mutant table has no rows over the fetch scheduler's lines changed
  since the writeback draw (commit e22f884), because its RTL is being
  changed. They are to be drawn with ``python3 dv/mutants/mutate.py draw
  fetch_sched rtl/fetch/fetch.f unit-fetch_sched --since e22f884``. Rows 68,
  76 and 77 are proved equivalent with Yosys's equivalence passes
  (equiv_make, equiv_simple and equiv_induct) on a mutated copy of their unit
  at the small build's parameters by ``make mutant-equiv``, which runs by
  hand and not in CI. These are not eqy proofs, because eqy took five to eight
  minutes to partition each unit and had proved 2,839 of the 13,178
  partitions of the translator after another eight minutes. Rows 70 and 71 are still argued from the
  RTL and have no proof. Row 70 leaves the lane array's select copies
  different from the RTL after a reset or stop, so a proof must show that no
  valid stage reads them before the next beat, which needs a miter of the two
  lane arrays with that argument as its invariant. Row 71 holds only while the
  query elements beyond the head size are zero, as the query loader writes
  them, so it can be neither killed with a legal input nor proved without a
  miter that assumes this rule.
- ``make formal`` runs in CI with the short tasks only (the ``ci`` set of
  ``formal/tasks.txt``). The lane tasks, every fetch completeness task,
  ``bound_pdr_full``, the append cover, the final filter tasks and the
  invalidate BMC task run only with ``make formal-long``, by hand.

- The lane bound harness of the soundness proof
  (``formal/soundness/bsk_lane_bound_fv.sv``, tasks ``lane0`` to ``lane27``
  and ``lanes_cover``) still names the lane array's former key select copies
  ``h128_lanes`` and ``beat_index_lanes``. The lane array now holds one-hot
  copies ``select_h128_lanes`` and ``select_h64_lanes``, so these tasks do not
  elaborate on this release, and they were not run.
- The fetch scheduler's slot gate still holds a key beat while two beats of
  one slot are in the lanes, although the lanes now forward a slot's score
  and live bits across their whole pipeline (``make unit-lane_array``, up to
  twelve beats of one slot back to back). No top-level case runs a
  fixed-latency memory with deeper lookahead.

2. Missed Targets
-----------------

- Small build timing before placement (``make synth``). On the RTL of
  commit 284e82e the layout estimate meets the 2,604 ps clock with a period
  of 2,192 ps, but the static report before placement, which times wires by
  fan-out without buffers, still shows negative slack in six units and the
  top level. Their worst endpoints are given in the following table.

  ================== ============ ==============================================
  Unit               Worst slack  Path
  ================== ============ ==============================================
  Fetch scheduler    −2,383 ps    Read clock of the reorder record tiles into
                                  the record load register
  Writeback          −329 ps      The midpoint product's own mantissa copy
                                  into that product
  Threshold          −221 ps      Lane array's stage 8 item through the
                                  commit's bus hazard into the oldest index
                                  copy of the RAM pins
  V unit             −197 ps      Rescale lane's exponent register into its
                                  result shift
  Top level          −100 ps      ``s_axis_tlast`` into the append unit's
                                  slot page registers
  Command processor  −96 ps       Reorder buffer's output read pointer of
                                  the fetch scheduler into a counter
  Translator         −10 ps       Invalidate count of the CSRs into the
                                  invalidate's pending lines
  ================== ============ ==============================================

  The command processor's and the top level's endpoints of the table are
  cut by a register on commit 4e21534. The performance counters take the
  beat, translation, stall and drain events from a register, and the append
  writer captures a row's attributes from a registered one-hot enable, one
  cycle after the read of the row's first beat. ``make synth`` has not been
  run on that RTL, so the two units have no figure after the change. A run
  of ``make synth`` with two threads on commit 610ff3e, just before it, gave
  a layout estimate of 2,194 ps and these two endpoints at −117 ps (the
  VALUE_BEATS and KEY_DATA_BEATS counters from the reorder buffer's output
  read pointer) and −87 ps (the writer's row registers from its load
  select). The same run gave the top level six endpoints at −1.5 ps, the
  append unit's slot base registers from ``s_axis_tdata``, whose enable is
  decoded from the header checks. These were not changed. The command
  processor's synthesis alone (the first step of ``make pnr-bsk_cmd_proc``)
  still gives −78 ps in its static report, from the descriptor fetch's
  queue register into queue control's record slot, and its layout meets the
  clock with 255.2 ps to spare.

  The lane array (+79 ps) and the softmax (+65 ps) meet the clock in that
  report, and the scoreboard and the query loader have no endpoint among
  its 20,000 worst, which reach +342 ps. The register-file tiles of 64 words
  double the macros that one address register drives, which lengthens the
  fan-out paths into the RAM pins. The paragraphs below give the figures of
  the runs made during this release on the units' own branches.
  The lane array (+117 ps), the softmax (+166 ps) and the query loader
  (+315 ps) meet the clock in that report, and the scoreboard has no
  endpoint among its 20,000 worst. The same target on the release's RTL
  before this round gave a period of 2,272 ps, with the V unit at −911 ps
  (stage buffer's read address register into the address pins of its
  64-word tiles), the writeback at −563 ps (normalizer mantissa into its
  midpoint product) and the threshold unit at −526 ps (lane array's stage 8
  item into the oldest tile mask), the fetch scheduler at −925 ps, the
  command processor at −239 ps, the translator at −103 ps and the top level
  at −87 ps. This round changed only the V unit, the writeback and the
  threshold unit, so the other units' figures come from RTL changed earlier
  in the release or from the variation between runs that the paragraphs
  below describe. The register-file tiles
  of 64 words double the macros that one address register drives, which
  lengthens the fan-out paths into the RAM pins. The paragraphs below give
  the figures of the runs made during this release on the units' own
  branches.

  On the timing changes' own branch, before the other units' changes were
  merged, the lane array (+59 ps), softmax (+150 ps) and query loader
  (+233 ps) met the clock. Two attempts were made on the command
  processor, the V unit, the writeback, the append unit and the softmax in
  this release, each measured by ``make synth``. The run before them gave
  the command processor −655 ps (reorder buffer's output read pointer into
  the descriptor fetch's error address), the V unit −288 ps (rescale
  mantissa register into a partial product of the rescale lanes), the top
  level −212 ps (intake's packet slot into the append unit's owed release
  counters) and the writeback −141 ps (normalizer mantissa into its midpoint
  product). The first attempt registered the descriptor response, counted
  the append releases through a register, and gave each rescale partial
  product and each four normalizer elements their own operand copies. It
  gave the best figures of the V unit (−52 ps, in the accumulator sum), the
  writeback (+51 ps), the top level (+61 ps) and the softmax (+234 ps), with
  a period of 2,444 ps, but the command processor stayed at −654 ps in the
  descriptor fetch's beat field enables. The second attempt decoded those
  enables a cycle ahead, took the fetch outcome into queue control by the
  queue's own state and copied the V unit's accumulator selects per 15 bits.
  It gave the command processor its best figure (−83 ps) and the run in the
  table above. In that run the descriptor fetch's error address and the
  append unit's release counters meet the clock by more than 450 ps (they
  are not among its 20,000 worst endpoints) and the rescale partial
  products miss by 1 ps, but the writeback's midpoint product misses by
  387 ps, against +56 ps in the first run with the same writeback RTL. The
  writeback, V unit and top-level endpoints of the table lie on paths whose
  RTL did not change between the two runs, so the figures move by hundreds
  of ps between runs whose RTL differs in a few lines. A run on the
  RTL before the header hold of the append unit gave a period of 2,248 ps,
  with the fetch scheduler at −846 ps, the command processor at −604 ps, the
  writeback at −465 ps, the scoreboard at −464 ps, the top level at −307 ps,
  the threshold unit at −86 ps and the V unit at −62 ps, while the lane
  array (+149 ps) and the translator (+143 ps) met the clock. The release
  before gave 2,222 ps, and before its register copies the same target gave
  −5,605 ps for the V unit, −3,249 ps for the fetch scheduler, −2,201 ps for
  the scoreboard, −2,173 ps for the lane array, −749 ps for the command
  processor, −353 ps for the writeback and −224 ps for the translator.

  Since that run the scoreboard selects its read address from a registered
  request of the lanes without the stall term, and the lane array selects
  its key bits with one-hot copies of the beat index. The run of ``make
  synth`` on commit 074413e below includes these changes. Synthesis of each unit alone, the synthesis step of
  ``make pnr-<unit>`` with two threads, gave the worst slacks in the
  following table before and after these changes.

  ================== ============ ============ ================================
  Unit               Before       After        Worst endpoint after
  ================== ============ ============ ================================
  Scoreboard         −327 ps      +988 ps      Slot pool list from the release
                                               input
  Lane array         +350 ps      +305 ps      Beat result valid output
  Lane core          (new)        +195 ps      Beat result valid output
  ================== ============ ============ ================================

  Before the change the scoreboard's worst path ran from the lanes' read
  valid through the address select into 16 macro address pins. The worst
  path through the lane array's key select into the first sums of the lane
  tree went from +740 ps to +916 ps in the same runs. The threshold unit
  (+590 ps) and the query loader (+454 ps) were not changed.

  The translator's path has been cut at a register since that run, by a
  second response register in each lookup pipeline and by registering the
  epoch releases, which the run on commit 074413e below includes. The synthesis
  step of ``make pnr-bsk_bt_xlate``, run alone on the translator with the
  small build's parameters, gives 37,589 cells, 4,738 registers, 4,289 um2
  and a layout estimate of 1,613 ps, against 20,514 cells, 3,866 registers,
  2,518 um2 and 1,462 ps for the release before. Its latest paths run from a
  job's head position into the share pointer and from the fill return
  (``fill_rd.rsp_valid``) into the epoch counts. The layout and the
  equivalence check of the translator were not run.
  epoch releases. Since commit e22a9fa the install and the lookups also take
  the oldest fill's line, owner, first quarter, epoch and stale bit from
  registers, which load the entry that the read pointer will reach. The read
  pointer then drives no select in front of the slot lines. ``make synth``
  has not been run again, so the −103 ps of the table has no later figure.
  The synthesis step of ``make pnr-bsk_bt_xlate``, run alone on the
  translator with the small build's parameters, gave 37,589 cells, 4,738
  registers, 4,289 um2 and a layout estimate of 1,613 ps before the change,
  and gives 37,250 cells, 4,801 registers, 4,262 um2 and 1,773 ps on commit
  e22a9fa. Its latest path runs from a job's head position into the share
  pointer, which the change does not touch, so the estimate moved by the
  spread between runs. A report of the paths into the slot lines from the
  same synthesis script, run outside make with one thread, gave an arrival
  of 1,649 ps from the read pointer before the change and 1,569 ps from the
  oldest fill's registers after it. The layouts of the translator on this
  RTL are in the README.

  The fetch scheduler's slot word path of the table above has been cut
  since that run. Each slot table is split by tile into four RAMs of four
  tiles, every RAM has its own write registers, and the slot lookup
  address of a key beat comes from a register per stream. ``make synth``
  on commit 074413e (one thread, 89 minutes, 3.5 GiB), which has these
  changes but not the registered reservation count, gives the fetch
  scheduler −924 ps, now from the reorder buffer's selected entry address
  register into the address pins of its 32 beat data tiles. The slot word
  path is no longer among its failing endpoints. That run gives a period
  of 2,193 ps, 1,145,452 cells, 179,673 registers, 417 macros and
  210,074 um2. The other units' worst slacks in it are the V unit −911 ps,
  the top level −196 ps, the threshold unit −185 ps, the writeback
  −109 ps, a RAM wrapper −84 ps and the command processor −36 ps, while
  the translator (+21 ps), lane array (+79 ps), softmax (+190 ps), query
  loader (+288 ps) and scoreboard (+359 ps) meet the clock. The
  scoreboard, lane array and translator changed after the run of the table,
  as the paragraphs below say, and the table keeps that run's figures. The
  synthesis step of ``make pnr-bsk_fetch_sched`` (small build, two
  threads) gives the worst static slacks in the following table, before
  and after these changes.
  The V unit, the writeback and the threshold unit were changed in this
  round for the paths of the run before it, named above. Their changes are
  the following:

  * the V unit's staging RAM is built as four rows of banks of two tiles,
    each bank with its own address and enable registers, and the read row
    is picked by a one-hot select per 32 bits;
  * the V unit's weight buffer is built as rows of 64 words, with a read
    and a write pointer for each slice and row, and the MAC drives the
    accumulator valid and last outputs from copies of their own;
  * the writeback picks the cluster of the next job a cycle ahead, so its
    accumulator ready comes from its own registers, and picks the row of
    that cluster by a one-hot copy per element;
  * each element of the writeback's normalizer takes its midpoint product
    from its own copies of the mantissa and the normalized denominator;
  * the threshold unit loads its commit registers without waiting for the
    bus hazard and takes G in the cycle of ``commit_done``, keeps the zero
    and one flags of its open count in registers, registers the selects
    of the commit word and the ring's own term a cycle ahead, copies the
    oldest index for its RAM pins and the offset for each tile index,
    splits the threshold subtraction into halves and reads its bound
    table every cycle.

  The threshold unit's proof (``make formal``, tasks ``soundness:threshold``
  and ``soundness:threshold_cover``) passes on this RTL with new invariants
  for the copies, G one cycle after the take, and a broadcast value that is
  compared only where it is valid, because the offset copies lag a start by
  a cycle. On the loaded machine ``soundness:threshold`` took 149 to 463 s
  of wall time for 58 to 74 s of CPU time over four runs of the round's
  RTL, against its CI limit of 300 s, so a busy CI host may stop it
  undecided.

- Layout of the fetch scheduler (``make pnr``, ``bsk_fetch_sched``). Its two
  layouts of the previous release, with 36 ``fakeregfile_128x64``, did not
  converge in detailed routing and ended with 3,809 and 4,233 violations,
  nearly all on M4 at the macro pins. The cause is that macro's abstract
  (see the weakness on register-file tiles in section 4), which the RAM
  wrapper no longer uses. The unit was not laid out in this release,
  because its RTL was being changed, so it has no figure on the current
  tiles.

  ========= ============ ========== ================================================
  RTL       Worst slack  Estimate   Worst endpoint
  ========= ============ ========== ================================================
  610ff3e   (lost)       −173 ps    Latest path of the estimate from the job port
                                    (``job[0].job[922]``) to ``xlate[0].rsp_ready``
  c9e9038   −1,887 ps    −130 ps    Record RAM of the reorder buffer through the
                                    sector sum (fan-out 18, into the beat slot
                                    table's address pins) into ``load_meta``
  9fdb87c   −876 ps      −112 ps    Selected entry's address register of the
                                    reorder buffer into the address pins of its
                                    32 beat data tiles (fan-out 32)
  ========= ============ ========== ================================================

  The run on 610ff3e lost its static report, because its reference was
  written from sources that had changed during the run. The remaining path
  has one address register for the 32 tiles of the beat data RAM, which
  the RAM wrapper drives from one port. Banking that RAM by 64 words with
  an address register per bank would cut it, but the fetch completeness
  harness reads the RAM's array by its present name.

- Setup of the fetch scheduler at the WC corner in layout (``make
  pnr-bsk_fetch_sched equiv-bsk_fetch_sched``, two synthesis threads, two
  router threads). The unit was laid out twice on the 64-word tiles, and
  both layouts routed every net with no violation and passed the
  equivalence check, but missed setup at WC on paths from an input port to
  an output port. Every path between registers met the clock at both
  corners. The figures are given in the following table.

  ======== ======= ======== ======== ===== ===== ======== ======= ======== ======= ============ =======
  Layout   RTL     Cells    Routed   Open  DRC   WNS WC   WHS WC  WNS BC   WHS BC  Equivalence  Minutes
  ======== ======= ======== ======== ===== ===== ======== ======= ======== ======= ============ =======
  First    c9e9038 101,915  153,751  0     0     −173.3   +23.9   +72.8    +10.9   pass         22.6
  Second   9fdb87c 103,896  155,846  0     0     −184.3   +30.1   +62.5    +3.3    pass         35.7
  ======== ======= ======== ======== ===== ===== ======== ======= ======== ======= ============ =======

  Slacks are in ps, both layouts hold 70 macros, and the minutes are those
  of the router. The equivalence check let the netlist give any value
  where the reference holds x, because the unit's reference holds an x
  constant (see section 4).

  The first layout took the RTL of commit c9e9038 (slot tables in banks,
  job fields from a register), and the second that of commit 9fdb87c,
  which adds the slot lookup address in flip-flops and the reservation
  count from registers. The failing endpoints of the first layout at WC
  were ``xlate[0].rsp_ready`` (−173.3 ps, from ``append_table.ppn[3]``
  through the burst translation), ``perf_read_beats[0]`` (−89.2 ps),
  ``fill_rd.req_ready`` (−53.0 ps) and ``slot[0].reserve_count[1]``
  (−1.4 ps). The synthesis estimate gives the path to
  ``perf_read_beats[0]`` from ``m_axi_rid`` through the read ID's kind. The second layout missed at WC on the same three
  endpoints (−184.3 ps, −137.9 ps and −45.4 ps), on ``xlate[0].req_valid``
  (−8.3 ps) and on the tile retirement's ``retire[0].token_base[9]``
  (−2.7 ps), and no longer on the reservation count. The first layout
  holds the best figure. The three largest misses run through the burst
  translation, the AR issue and the status counters, which this round did
  not change.

  A path from input to output has 20% of the period under
  ``syn/bsk_unit.sdc``, and at WC the port clock's latency spread takes
  about 170 ps more of it (section 4). The job fields are now taken from a
  register in the unit. Before that change the synthesis step's latest
  path ran from the job port (``job[0].job[922]``) to
  ``xlate[0].rsp_ready``, and in the synthesis step of both layouts it runs
  from the in-flight table input (``append_table.kv_base``) to the same
  output. The previous release's worst path in layout, −382 ps from
  ``job[0].job[945]`` to ``vrun[0].req_ready``, has no endpoint among
  the ten worst port endpoints of either layout. The previous release's
  two layouts on the 128-word tiles had not converged in detailed
  routing.

- Read port data ratio in the key phase, target at least 90% (``make perf``,
  4,096 tokens, group 8, H = 128, 200-cycle memory), missed by both profiles.
  On the merged release, with the lookahead
  depth by plane, the per-stream issue lanes, the kept translations of key
  and value bursts and the translation cache shares, ``top-top_perf_gqa``
  gives 72.5%, 72.8% and 72.7% with seeds 1 to 3 (71.6% to 71.9% without
  discarded beats, which are 1.2% of the window's beats), and
  ``top-top_perf_scattered`` gives 77.9%, 80.3% and 76.2% (73.1% to 77.0%
  without discarded beats, 4.0% to 4.2%). The offset-maximum case gives
  73.0%. Before this round the same targets
  gave 73.9%, 77.1% and 77.6% (gqa) and 90.6%, 88.8% and 90.2% (scattered),
  with 8% to 12% of the window's beats discarded. The drop comes from the
  depth table, which keeps the discarded beats under 5% of the key beats
  but allows no lookahead below plane 5 and so lengthens the last tiles'
  chains. The idle slots of the gqa window with seed 1 are 870 with no
  ready run, 627 waiting for translation, 140 for reorder space, 123 with
  every read ID in use and 173 other. The schedule model bounds the ratio
  at 96.5% (grouped) and 97.0% (scattered), set by the port at every window
  up to 128 IDs and 512 reorder beats, so the window stays at 64 and 256.
  Its own schedule with the same depth table gives 71.6% to 72.7% and 77.9%
  to 78.7%, within three points of the RTL, but it counts no translation
  wait, which the RTL shows in about a twelfth of the window. A search of scheduling
  rules in the model found rules that reach a worst run of 92.2% over both
  profiles and seeds 1 to 3 with at most 4.4% of the key beats discarded
  (section "Scheduling Policies" of the microarchitecture document, ``make
  sched-model``). The RTL has none of those rules, and the largest of them
  needs a weight buffer of four tiles. ``top-top_perf_gqa`` and
  ``top-top_perf_scattered`` fail on this miss.
- The translation cache shares cost the bandwidth jobs a few points,
  measured on the translator's changes alone, before the fetch scheduler's
  changes of this round were merged. With them the grouped and scattered make targets give 72.0% and 87.1%, against
  73.9% and 90.6% for the release before, run again on a copy of it, so
  ``top-top_perf_scattered`` now misses the target too. The simulator with
  seeds 2 and 3 gave 77.6% and 73.7% (grouped) and 87.5% and 87.0%
  (scattered), against 77.1% and 77.6% and 88.8% and 90.2% for the release
  before. The offset-maximum case is unchanged at 73.6%. Each job reads its
  four block-table lines four times in all, three of them ahead, with or
  without the shares. Trials on copies ruled out the share size (20 slots
  gave the same 87.1%), the registered releases (87.1%) and the wait for a
  spare slot (87.1%), while a fill ahead at the third quarter gave 83.4% and
  a single response register 84.1%. The cause has not been found.

- Large build timing (``make synth-large``): the layout estimate misses the
  2,604 ps clock by 90 ps, a period of about 2,694 ps, on this release's
  RTL. Its latest path runs inside the V unit, from the MAC's accumulator
  valid register to the unit's ``acc`` output. A run with only the
  registers of the job link at each cluster's border gave 2,667 ps, the
  best figure, with the same latest path, and the release before gave
  2,834 ps, with its latest path from the dispatch's stop register of a
  cluster into that cluster's lane array, which those registers now cut.
  The estimate does not give the slack of whole paths across unit borders.
  The static report before placement shows negative slack in every unit,
  worst in the fetch scheduler (−5,666 ps, from the read clock of port 1's
  reorder record tiles into the record load register) and the V unit
  (−1,831 ps). The fetch scheduler's path did not pass a row select,
  because the record RAM holds 64 words in one row of two tiles. It ran
  from the record's sector field through the sector sum of the slot
  lookup, whose output drove the address pins of both streams' beat slot
  tables. The
  lookup address now comes from a register per stream, and ``make
  synth-large`` has not been run again. The synthesis step of ``make
  pnr-bsk_fetch_sched`` with the large build's parameters
  (``PNR_PARAMS_bsk_fetch_sched`` set to ``CLUSTERS=4 RD_PORTS=2
  GROUP=16``, one thread) gave −1,500 ps on commit 9fdb87c, from the slot gate's head slot register into
  its in-flight counts. The same step, run by hand with two threads on
  commit 610ff3e, gave −5,673 ps on the record path. The layout estimate
  went from −873 ps to −588 ps, with the latest path from
  ``beat_result.valid`` into the slot gate's in-flight counts in both
  runs. A register copy
  of the offset per tile in the threshold unit, and the commit's selects
  registered a cycle ahead, have not been tried. Two earlier runs gave
  2,604 ps clock by 83 ps, a period of about 2,687 ps, on the RTL of commit
  ebc2709. The best figure is still 2,667 ps, from a run of the release
  before those changes with only the registers of the job link at each
  cluster's border. The latest path of ebc2709 runs from the scoreboard's
  stall register (``stall_q``) to the lane array's stall input
  (``sb.stall``) in a cluster, so it has left the V unit and now lies
  between the scoreboard and the lane array, where this round made no
  change. The path of the release before, from the MAC's accumulator valid
  register through the writeback's cluster select and back into the V
  unit's chunk register, is gone, because the writeback now raises its
  accumulator ready from its own registers. The estimate does not give the
  slack of whole paths across unit borders. The other paths of the
  estimate that miss are listed in the following table. Commit ebc2709
  carries the register copy of the offset per tile index, and the commit's
  selects were registered a cycle ahead only later, in commit 185fd27.

  ============================================== =========== ==============
  Path                                           Slack       Unit
  ============================================== =========== ==============
  Scoreboard ``stall_q`` to lane array           −83 ps      Lane core
  ``sb.stall``
  Normalizer mantissa copy to midpoint product   −75 ps      Writeback
  Write arbiter order register to                −49 ps      Append unit
  ``m_axi_wvalid``
  Writeback ``burst_busy`` through the write     −47 ps      Writeback and
  arbiter's pick to ``m_axi_awlen``                          append unit
  Accumulator valid register to ``acc.valid``    −25 ps      V unit
  Offset copy through the threshold subtraction  −22 ps      Threshold
  Written tile into a ring maximum               −15 ps      Threshold
  ============================================== =========== ==============

  The later commits 2e12563 and 284e82e take the midpoint product back to
  a single product of its own operand registers, split the threshold
  subtraction into halves, decode the ring's own term a cycle ahead and
  drive the V unit's valid and last outputs from copies of their own.
  ``make synth-large`` was started on 284e82e but stopped unfinished at the
  end of the round, because the shared machine gave it about a third of a
  core, so these changes have no large-build figure. The static report of
  ebc2709 shows negative slack in every unit, worst in the fetch scheduler
  (−5,577 ps) and the V unit (−1,651 ps, from the weight buffer's read
  pointer through the row selects of its 18 tiles per slice, which 284e82e
  splits into rows of 64 words), then the writeback (−764 ps, from the
  cluster select copy into the normalizer's magnitude) and the threshold
  unit (−761 ps, from the lane array's stage 8 present bits through the
  commit's bus hazard into the oldest tile mask). Two earlier runs gave
  2,839 ps, with the latest path inside the fetch scheduler's run engine,
  and 2,933 ps, with it from ``m_axi_arready`` into the fetch scheduler.
  The ready of the read clients now comes from a skid pair at each client,
  which passes a request through when empty. On the same memory seed ``top-top_perf_gqa``
  gave 69.8% with it and 68.1% without it, and ``top-top_perf_scattered``
  77.7% and 77.9%, so it costs no bandwidth within the spread of one run. An
  earlier register slice at the read arbiter's output had lowered the gqa
  figure by about two points. Both synthesis runs above include the skid
  pairs. The slot gate now decodes its in-flight counts from a register of
  the slot at its read pointer. No flop array of the fetch scheduler
  exceeds 4,096 bits. The largest are the reorder buffer's entry tags
  (2,816 bits in four banks), the kept translations of a stream (1,920
  bits) and the read-ID tables (1,792 bits), which stay in flip-flops for
  the reasons given in the architecture's storage table.

3. Failing Tests
----------------

The following tests fail and are kept outside ``make test``.

- ``perf``, ``top-top_perf_gqa`` and ``top-top_perf_scattered`` (``make
  perf``) fail on the bandwidth miss of section 2.

4. Weaknesses
-------------

- ``formal/bin/run_task.sh`` lets an undecided task pass whenever its name
  appears as ``proof:task`` in double back-quotes anywhere in this file,
  also in an item that describes the task as passing. An item that names a
  task only to report a result therefore also waives its time-outs.
- ``syn/bsk_unit.sdc`` sets 10 ps of hold uncertainty, for the variation on
  the unshared branches of the clock tree that the propagated clock does not
  model. The figure is an allowance, because the platform's libraries carry
  no derate to take it from. Under it the hold repairs of this release's
  scoreboard layout inserted 13,661 buffers (18% of its 75,004 routed
  cells), those of the lane core 32,161 (9% of 357,721), the
  translator 2,322 (5% of 43,995) and the softmax 1,141 (4% of 32,127).
  The large build's scoreboard layout inserted 24,163 (27% of 90,559). The
  V unit's layout on commit 342236f had 28,767 (6% of 452,892), and with
  50 ps the V unit's layout of the previous release had 99,074 (19%).
- ``syn/bsk_unit.sdc`` leaves the hold of paths from an input straight to an
  output (``set_false_path -hold``) to the block, where nothing times it yet.
  These paths are the reset terms of the valid and ready outputs. The
  virtual clock of the ports has one latency that spans the clock trees of
  both corners, and with it the writeback read such paths as hold misses of
  up to 51 ps at the BC corner in a run before the exception.
- The RAM wrapper builds arrays of 64 words or more from
  ``fakeregfile_64x64`` tiles, and a 128-word array takes two rows of them
  with a row select behind the read data. The platform's
  ``fakeregfile_128x64`` abstract is not used, because its M4 supply straps
  start 24 nm from the pin column, where M4 needs 72 nm from metal 25 nm or
  wider. 78 of its 210 signal pins share a height band with a strap, so any
  wire on them is a violation, and the V unit's first layout of the
  previous release had 3,755 violations at such pins. Two 64-word tiles take
  458.6 um2 where one 128-word tile took 275.2 um2. Counted from the RAM
  table of the architecture, the small build holds 418 macros instead of
  312 and the large build 1,664 instead of 1,224. The figures of ``make synth``, ``make synth-large`` and
  ``make gls`` in the README were taken with the 128-word tiles and have not
  been run again. The mapping was checked by a simulation of the wrapper
  with the tile models against a plain array (five sizes from 32 × 40 to
  256 × 100, about 2,900 reads each), which is not part of ``make test``.

- The glue unit's reference for the equivalence check holds no x constant
  on commit 4e21534. The nine selects with an x default came from registers
  of the append unit that were loaded in exclusive branches under a reset
  and an enable (the intake's packet state on ``take`` and the writer's
  loader on its buffer read). Each now takes one select under its own
  enable. The fault merge no longer indexes its request vector, and the
  append writer's plane select reads an element padded to 16 bits. The
  synthesis step of ``make pnr-bsk_attn_glue`` writes no x finding and no
  read past the end of an array, and the equivalence job
  of ``make equiv-bsk_attn_glue`` passed without letting the netlist take
  any value where the reference has x. The same holds for
  ``make equiv-bsk_cmd_proc``. Both units are listed in ``PNR_X_FREE`` of
  the Makefile, so an x finding now fails their checks.
- The fetch scheduler's reference for the equivalence check holds an x
  constant, as the findings of the synthesis step of ``make
  pnr-bsk_fetch_sched`` show, and the release before these timing changes
  gives it as well. Its equivalence job therefore lets the netlist give any
  value where the reference holds x. Where the constant comes from has not
  been traced.
- After the clock tree the port clock of ``syn/bsk_unit.sdc`` has an early
  and a late latency that span the trees of both corners. A path from an
  input straight to an output is launched at the late latency and captured
  at the early one, so at WC it loses the spread (169 ps in the first
  layout of the fetch scheduler, 367 ps against 198 ps) on top of the 20% of the period that the port
  budgets leave it. Between two registers of neighbouring units on one
  tree, at one corner, the real difference is the skew alone.
- The equivalence job of the glue unit uses ``golden_x: dont_care``,
  because its reference holds x constants, so the netlist may give any
  value there. They are the defaults of nine selects that feed registers of
  the append unit with a reset and an enable (the intake's packet state on
  ``take`` and the writer's loader on its buffer read). Whether such an x
  can reach a register's input has not been traced. The two reads that
  could pass the end of an array in the glue unit are gone. The fault merge
  no longer indexes its request vector, and the append writer's plane
  select reads an element padded to 16 bits (its plane count wraps at 11,
  so that read never passed the end).
- The translator's large-build reference holds x, so its equivalence job
  (``make equiv-large-bsk_bt_xlate``) lets the netlist give any value where
  the reference holds x, as the glue unit's does. With four clusters and the
  append path there are five share owners in a 3-bit field, and the install
  reads the share pointer ``share_next`` by the oldest fill's owner, which
  synthesis reports as a read that can pass the end of the five entries.
  The fill table only ever holds owners 0 to 4, so the read never passes
  the end in operation. Reading the pointer through a loop over the five
  owners would remove the x. The small build has two owners in a 1-bit
  field and no such read.
- Two mutants of the oldest-fill registers of commit e22a9fa, each applied
  to a copy, survive ``make unit-bt_xlate`` with seeds 1 to 3. The first
  leaves out the load of a fill sent in the cycle in which the read pointer
  reaches its entry, which matters only for a fill answered in the cycle
  after its request. The bench answers fills after four cycles at the
  least. The second leaves the stale mark of an invalidate's flip out of the
  registered copy, which matters only for a fill that returns in the cycle
  after the flip. Neither mutant is in the mutant table, and no test covers
  either cycle.
- The large-build layouts read copies of the five interfaces that have a
  ``GROUP`` parameter, in which the Makefile changes the default from 8 to
  16, because the interface ports of a unit synthesized as the top take the
  interface's default. The copies differ from the RTL only in that line. A
  copy whose default line does not match the expected form stops the target.
- Synthesized alone by the first step of ``make pnr-<unit>`` (the unit
  constraints, two threads), units still show negative slack in the static
  report before placement, and this release's timing changes did not lower
  it there. The following table gives the worst slack on the RTL before and
  after those changes.

  ===================== ======== ======== =====================================
  Unit                  Before   After    Worst endpoint after
  ===================== ======== ======== =====================================
  ``bsk_cmd_proc``      +446 ps  −35 ps   Queue control's record slot from the
                                          descriptor fetch's queue register
  ``bsk_v_unit``        −435 ps  −562 ps  Top partial product of a rescale
                                          lane from the chunk register
  ``bsk_writeback``     +368 ps  +364 ps  Job entry output from the
                                          accumulator valid input
  ``bsk_softmax``       +368 ps  +368 ps  Survivor ready output from the
                                          record kind input
  ===================== ======== ======== =====================================

  The V unit's worst endpoint before was a product of the MAC array. The
  layout estimate of each run meets the clock.
- The references of the command processor, the softmax, the V unit and the
  writeback for the equivalence check no longer hold x constants. These
  came from selects that synthesis builds from exclusive branches loading
  constants into one register, from masked writes of some fields of an
  array entry, and from a table index that could pass the end of the table.
  The synthesis step of ``make pnr-bsk_cmd_proc``, ``pnr-bsk_softmax``,
  ``pnr-bsk_v_unit`` and ``pnr-bsk_writeback`` writes no x finding on this
  RTL, so their equivalence jobs no longer let the netlist give any value
  where the reference held x. The command processor's layout and
  equivalence check passed on commit 4e21534. Those of the other three
  units have not been run on this RTL.
- The append unit has no layout or equivalence job of its own. It is laid
  out and checked as part of the glue unit ``bsk_attn_glue``.
- In the large build each read port carried data on 17.8% and 21.1% of the
  cycles of its key windows at the start of this round (``make perf``,
  ``top_perf_ports_large``, four 4,096-token jobs with a group of 16, two
  clusters on each port, 200-cycle memory). The idle counters charged 53,270
  of port 0's 68,365 cycles and 51,679 of port 1's 72,542 to translation:
  the four clusters' open pages do not fit the 64-entry cache, and each miss
  stalls the lookups of its port for a fill. With key translations kept
  per tile and value bursts looking up, the ports carried 33.1% and 27.0%
  (29.3% together) in 34,240 and 54,940 key-window cycles, with 17,890 and
  33,958 idle slots charged to translation. Value bursts now use the kept
  translations as well, and the ports carry 61.1% and 59.5% (60.2%
  together) in 18,238 and 24,968 cycles. Translation holds 2,552 and 2,546
  idle slots, and the translator reads 32 block-table lines, 12 of them
  ahead. No target is set for the large build.
- At H = 64 the V unit pairs only queries of opposite parity, because even and
  odd queries keep their accumulators in separate RAM banks. A slot whose
  remaining kept pairs all lie in queries of one parity takes one cycle per
  pair. In ``make top-top_head_dims`` the two H = 64 jobs (group 8 with 300
  tokens, group 5 with 517 tokens) took 0.560 and 0.600 MAC issue cycles per
  kept pair, against 0.5 for two pairs every cycle. Counting every cycle with
  a slot record at the head of the weight buffer, waits for values included,
  both took 0.70 to 0.71 cycles per kept pair on seeds 1 and 2. The V unit
  checker prints these figures at the end of each job's drain.
- The V unit's drain sends at most two accumulator chunks every three cycles,
  because a chunk read is committed at the registered RAM pins a cycle before
  the chunk register can tell whether writeback will take its chunk. A job of
  group 8 at H = 128 drains its 32 chunks in about 48 cycles instead of 32.
  This follows from the design and was not measured.
- Translated bursts now wait at AR issue in a key lane and a value lane per
  stream, and the lane hold round of ``make unit-fetch_sched`` holds beats
  on every cluster. Lookups of a port are still answered in one order, so a
  second burst of a stream whose lane is full, or a burst behind a
  translation miss, holds back the bursts behind it in that order.
  Block-table fills have four reorder beats of their own but still leave the
  reorder buffer in the order of port 0's first stream, so a key beat of
  that stream that waits on its lanes delays the fills behind it.
- A lookahead read of a sector that dies while the read still waits ahead
  of AR issue is not dropped there, as the fetch window's rules ask. It is
  read and its beat is discarded by the lanes, and it counts among the
  discarded beats of ``make perf``.
- Slots carry no generation and a beat is not checked against one. The
  design keeps a chain's slots until its last run completes, so a beat of a
  chain never meets a slot given to another sector and every beat completes
  the run it was issued in. A lookahead run also covers exactly its parent's
  sectors, so two runs with different chains are never merged.
- The idle counters charge nothing to a cycle in which a read is issued with
  an empty backlog, because the backlog is taken after the cycle's own
  handshake. The schedule model charges such a cycle to "other". The
  translation cause also covers the fixed latency of the lookup pipeline,
  about five cycles a burst, where the model counts it as no ready run.
- The counts of dropped and replaced translations owed to the translator
  are 8 bits wide, as are the other owed counts of the translation stage. A
  port keeps at most 128 entries, so one flip fits, but a read that stays
  in flight while many tiles open behind it could in principle overflow the
  open bank. The fetch scheduler checker asserts that both banks stay
  below 200, and no case reaches that.
- On a 131,072-token job of the grouped decode profile (``make
  top-top_perf_long``, 200-cycle memory, seed 1) read port 0 carries data on
  85.5% of the key-phase cycles. No target is set for long jobs. The
  translation cache answers 2,048 lookups, one a page, with one miss, and
  the translator reads the 128 block-table lines of the job once each, 127
  of them ahead. The idle counters charge 6,152 slots to translation. Before
  the value bursts used the kept translations and the fill ahead moved to
  the second quarter, the same case gave 54.9%, 2,584 lookups, 266 misses,
  303 line reads and 55,056 translation slots. The value lookups of the
  older tiles missed on lines that had left the job's share. The fill ahead
  alone at the second quarter gave 55.1% and 200 misses, and at the first
  lookup of a line 54.8% and 202 misses. The kept value translations alone,
  with the fill ahead at the last quarter, gave 78.2% and 113 misses.
- A large-build cluster owns three slots of four entries, less than a line,
  so a job that reads its table in token order reads each line twice in the
  translator bench, and its fill ahead still waits for the last quarter.
  Made at the second quarter it read a line up to five times in the bench.
  The large build's long-job figures have not been measured.
- The value-path stall cycles of the bandwidth job are counted by
  VALUE_STALLS but not reported by ``make perf``.
- While an APPEND_WRITE record waits to be passed on, responses to output
  and record writes wait as well, because the write arbiter lowers the shared
  ``m_axi_bready`` for both sources. This cannot deadlock, because neither
  the fault merge nor the fault buffer waits for a write response. The merge
  serves its four sources in rotation and the buffer takes a record in every
  cycle except one that takes a descriptor fetch fault or a failed fault ring
  write. The record is therefore taken within seven cycles: one for the
  merge's grant register to reach its source, three for the other sources,
  one for a descriptor fetch fault, one for a failed fault ring write whose
  response was taken before the wait began, and its own. This bound was
  found by reading the RTL and has not been measured. Writeback
  itself no longer lowers ``m_axi_bready``, so append responses do not wait
  for its RECORD_WRITE records.
- The drain figures of ``make reconfig`` count from the last transfer in the
  regions an operation affects, as the testbench sees them. Where a job keeps
  reading the same pages after an invalidate has flipped the epoch, as in
  top_inv_all_traffic, reads that the invalidate does not wait for count too,
  so the figure can read low. ``make reconfig`` runs the small build only.
- A job that a cluster fence returns to its queue runs with the settings
  of its new dispatch, so a settings commit between its two dispatches
  changes its set, as section "Cluster Fence" of the datasheet now says.
  The rule was read from the RTL's requeue path, which rewinds SQ_HEAD so
  that the descriptor is fetched and checked again. No case covers it.
- ``make coverage`` on this tree hits all 77 cover points, 98.8% of lines
  and 99.1% of branches, with 167 runs passed. Among them are the ten cover
  points of the fetch completeness harness, five for each stream count,
  which the bench's directed runs below now reach.
- Cover points of the formal harnesses in their simulation benches. The
  fetch completeness bench directs four of its six runs. Runs 0 and 1 hold
  the watched beat of a key burst at memory until every older beat has left
  and then stall the key client on it for two cycles, so its release waits
  seven cycles. Runs 2 and 3 issue a 16-beat value burst alone when the
  buffer tail of the last stream lies within 15 entries of the end, so its
  last beat passes the end of the buffer. Only runs 4 and 5 leave the kind,
  beat and issue time of the watched beat random. The directed runs read the
  harness's own signals by name (the watched beat's state, the beats left per
  read ID and each burst's issue), so a change to those names breaks the
  bench. The soundness bench hits all three of its cover points.
  ``dv/bin/cov_report.py`` applies exclusions to RTL lines only. CI runs
  ``make coverage``, whose top-level cases are only those of the test plan's
  cover-point table, and ``make coverage-full`` runs every small-build case
  outside CI.
- The scoreboard's banks read in every cycle out of reset, whether or not
  the lanes or retirement asked for a word, so that no request logic drives
  the macros' enable pins. The power of these reads has not been estimated.
- In the large build the units of a cluster see a job's start and stop a
  cycle after the fetch scheduler, because of the registers at the
  cluster's border. The small build has no such registers, so only the
  ``_large`` cases of ``make test`` cover this lag.
- The simulator draws the random start state of a two-state run when it
  builds the bench, so runs of different seeds cannot share a build. The
  top-level cases of a build share one build per seed, but each unit bench
  is still built four times (three seeds and the four-state run), and each
  mutant twice.
