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
  not laid out. The block's own glue (``bsk_attn_top``, ``bsk_cluster``, the
  fault and job-error merges) and the append unit ``bsk_kv_append`` are not
  laid out. A path that crosses a unit border is timed in layout only
  against the port budget of ``syn/bsk_unit.sdc`` (40% of the period on each
  side), and across the whole block only by the estimate of ``make synth``.
- The gate-level run (``make gls``) covers the small build's synthesized
  netlist only, without timing, with the reset check and one top-level case.
  The survivor monitor cannot be bound in the netlist, so survivors and scores
  are not compared there. The large build's netlist has not been run. The
  last run took the netlist of ``make synth`` on this release's RTL before
  the command processor's queue-count parameter and the reorder buffer's
  data-width parameter were added, both with the old values as defaults.
- The quiesce, abort and fence bounds (``make formal``, tasks of
  ``quiesce.sby``) hold for queue control and dispatch only, with the
  descriptor fetch, arbiter and record writer replaced by assumptions. The
  invalidate drain has no bound in any proof. The simulation checker of the
  command processor holds the quiesce bound, but not the abort or fence
  bound.
- Fetch completeness (``make formal``, tasks of ``fetch_complete.sby``) is not
  proved. The induction is split into one task per invariant group, at 1
  stream, 2 read IDs, 16 reorder beats and 2 data bits (``small_*``) and at 2
  streams and 32 beats (``large_*``). Five of the six ``small`` tasks pass,
  and ``small_entries`` stayed undecided. Yices was stopped by its 50-minute
  timeout on the harness's branch and by the task's one-hour timeout on the
  merged release, with the base case passed, and runs with Bitwuzla, with the group split in two and with a
  seventh group that places every entry by its burst's base were stopped by
  hand after 17 to 50 minutes. Four ``large`` tasks pass, and
  ``large_entries`` and ``large_watch`` were not run. ABC's pdr without the
  invariants was stopped undecided after 27 minutes. ``small_bmc`` found no
  failure in steps 0 to 14 before its timeout and ``large_bmc`` was not run,
  and no depth reached covers every behaviour at these sizes, as section
  "Fetch completeness" of "Bisoke-ATTN key path proofs" explains.
- Pruning soundness is proved by lemmas. The scoreboard's final filter and
  the report of a slot that holds a protected pair as live are not proved.
  The query loader's lemma covers one job with one row beat, without a stop
  or a read error.
- The append proof (``append:prove``, ``append:deep``) and the invalidate
  proof (``invalidate:bmc``) pass bounded at depths 24, 40 and 14. The
  unbounded tasks ``append:pdr``, ``append:pdr_header`` and
  ``invalidate:pdr`` were ended undecided after 59, 32 and 42 minutes, in
  frames 28, 29 and 10, and each fails ``make formal`` when it reaches its
  one-hour limit.
- ``make formal`` is not in CI. Its tasks took about 116 minutes one after
  another on a loaded machine. The proofs were run on their own branch before
  the final merge of the other units, and ``make formal`` has not been run as
  a whole on this release since.

2. Missed Targets
-----------------

- Small build timing before placement (``make synth``). The layout estimate
  meets the 2,604 ps clock with a period of 2,305 ps, but the static report
  before placement, which times wires by fan-out without buffers, still
  shows negative slack in seven units and in the append unit at the top
  level. Their worst endpoints in the last run are given in the following
  table.

  ================== ============ ==============================================
  Unit               Worst slack  Path
  ================== ============ ==============================================
  Command processor  −655 ps      Output queue read pointer of the reorder
                                  buffer into the descriptor fetch's error
                                  address
  Scoreboard         −500 ps      Score RAM read address from the stall
                                  register
  Fetch scheduler    −416 ps      Slot gate's read pointer into its in-flight
                                  flags
  V unit             −288 ps      Rescale mantissa register into a partial
                                  product of the rescale lanes
  Top level          −212 ps      Intake's packet slot into the append unit's
                                  owed release flags
  Writeback          −141 ps      Normalizer mantissa into its midpoint
                                  product
  Translator         −93 ps       Translated burst register of the read port
                                  into the epoch counts
  Lane array         −82 ps       Lane group's beat index copy into the first
                                  sums of the lane tree
  ================== ============ ==============================================

  The query loader (+31 ps), softmax (+114 ps) and threshold unit (+167 ps)
  meet the clock in that report. The run took the RTL before the
  queue-count and data-width parameters, which were added with the old
  values as defaults. The figures move by hundreds of ps between runs whose
  RTL differs in a few lines. A run on the RTL before the header hold of the
  append unit gave a period of 2,248 ps, with the fetch scheduler at
  −846 ps, the command processor at −604 ps, the writeback at −465 ps, the
  scoreboard at −464 ps, the top level at −307 ps, the threshold unit at
  −86 ps and the V unit at −62 ps, while the lane array (+149 ps) and the
  translator (+143 ps) met the clock. The release before gave 2,222 ps, and
  before its register copies the same target gave −5,605 ps for the V
  unit, −3,249 ps for the fetch scheduler, −2,201 ps for the scoreboard,
  −2,173 ps for the lane array, −749 ps for the command processor, −353 ps
  for the writeback and −224 ps for the translator. Each unit's designer
  made two attempts, and no further attempt was made. The scoreboard's read
  address select still follows the stall through the lane array's read
  valid, and a read request from the lanes without the stall term would take
  it off that path.

- Router DRC of the scoreboard and the fetch scheduler (``make pnr``,
  ``bsk_scoreboard`` with 32 ``fakeregfile_128x64`` macros,
  ``bsk_fetch_sched`` with 36). Detailed routing did not converge in two
  attempts on either unit, both with the platform's own macro abstracts.
  The scoreboard's first attempt, with a 2 um macro halo and 45% core
  utilization, had 3,334 violations after its fifth pass. The second, with a
  4 um halo and 30%, had 2,986 after its sixth pass, the best figure, of
  which 2,565 were spacing faults on M4 beside the pin edge of a macro. Both
  were stopped there by hand. The fetch scheduler's first attempt, with the
  shared settings (4 um halo, 30%), ended with 3,809 violations, the best
  figure, when the router gave up after five rounds. Its second attempt,
  with a 10 um halo across the pin edge, ended with 4,233. In both runs 96%
  to 98% of the violations lay within 1 um of a macro, nearly all on M4 and
  inside the macro outline, so more room around the macros is not the cure.
  The cause was found in the V unit's first layout, which failed the same
  way (see the weakness on macro abstracts in section 4). Neither unit has
  been laid out with the corrected abstracts, because each had its two
  attempts, so neither has timing, open net or equivalence figures.

- Setup of the fetch scheduler at the WC corner, seen after global routing
  in both layouts (``make pnr``, ``bsk_fetch_sched``). The worst path, at
  −382 ps and −381 ps, runs from the job descriptor input
  (``job[0].job[945]``) through the run engine, the key request and the read
  arbiter to the value run's ready output (``vrun[0].req_ready``). A path from input to output has 20%
  of the period under ``syn/bsk_unit.sdc``. Synthesis of the unit alone
  reports the same kind of path (``job[0].job[914]`` to
  ``query_rd[0].req_ready``) 292 ps short. Registering the key request
  ahead of the arbiter, or taking the job fields from a register in the
  unit, would take the job port off the ready outputs.

- Hold of the V unit at the BC corner (``make pnr``, ``bsk_v_unit``),
  missed by 1.8 ps in its second layout, which routed without a violation,
  met setup at both corners and passed the equivalence check. Two ends miss,
  the write address bit 0 (−1.8 ps) and read address bit 2 (−1.4 ps) of one
  ``fakeregfile_128x64`` of the weight buffer
  (``u_wbuf.g_slice[1]...g_column[1]``). The next worst end meets by 2.7 ps.
  The hold repair after global routing aims at a 20 ps margin, and where
  these ends lost it has not been analysed. The first layout stopped in
  detailed routing (see the weakness on macro abstracts in section 4), so
  no third was run.

- Layout of the query loader (``make pnr``, ``bsk_query_loader``, 81,974
  cells and 20,282 ports). The first run stopped at pin placement, because
  ports on every second track of M4 and M5 gave 6,280 places. Pins now take
  every track of M4 to M7 (21,956 places). The second run stopped in the
  clock tree step, where the added hold repair reached its cap of 60% of the
  instances, which then ended the step with an error. The repair now only
  warns at the cap. A third run with these settings inserted 106,736 hold
  buffers by the end of the repair after global routing, and its
  incremental global route then showed an overflow of 353,126. It was
  stopped there by hand, so the query loader has no routing, timing or
  equivalence figure. Its first hold repair found 33,687 ends that missed
  hold, for a unit of 16,884 registers, under the hold uncertainty named in
  the weaknesses below.

- Read port data ratio in the key phase, target at least 90% (``make perf``,
  4,096 tokens, group 8, H = 128, 200-cycle memory), missed by the grouped
  decode profile with 73.9% (``top-top_perf_gqa``) on the merged release.
  The scattered-survivor profile meets it with 90.6%
  (``top-top_perf_scattered``), and the offset-maximum case gives 73.6%. On
  the fetch scheduler's branch, before the lane array, scoreboard, threshold
  and V unit register copies were merged, the grouped case gave 75.5% and the
  same cases run by the simulator with seeds 2 and 3 gave 76.1% and 77.6%
  (grouped) and 88.8% and 90.2% (scattered), so the figure moves by a few
  points with the memory's return order, and the scattered profile misses
  the target with seed 2. The seeds were not rerun on the merged release.
  Before the reorder buffer's burst records moved into a RAM and the fetch
  timing changes, the two make targets gave 77.2% and 87.6%, and seeds 2 and
  3 gave 74.1% and 77.2% (grouped) and 86.8% and 88.9% (scattered). The
  cause of the drop from 75.5% to 73.9% in the merge has not been analysed.
  On the scheduler's own branch, before the testbench changes of the append,
  invalidate and large-build work were merged, the same target gave 78.9%
  and 91.9%. The read memory model's latency and return rules did not
  change in that merge, and the cause of the difference has not been found.
  Earlier figures were 71.9% and 76.9% (first build) and 73.5% and 84.2%
  (second attempt, slot reservation). The revised window added the tail
  lookahead. Its other rules (a reorder-beat cap for long runs, late runs of
  every open tile by age, earlier tile opening, 192 to 512 slots, 8 open
  tiles) lost in the closed-loop schedule model (``make sched-model``), so
  they were not built. In the model's grouped job the idle cycles of the key
  phase are about 700 with no ready run while the last tiles' chains run, 350
  with a full reorder buffer, 250 waiting for a translation fill and 140 with
  every read ID in use, in a window of about 7,000 cycles. The
  offset-maximum figure is 73.4%. ``top-top_perf_gqa`` fails on this miss.

- Large build timing (``make synth-large``): the layout estimate misses the
  2,604 ps clock. The last run, on this release's RTL, gave 2,834 ps, the
  best figure, with its latest path from the dispatch's stop register of a
  cluster into that cluster's lane array, across the large build's die. The
  static report before placement shows negative slack in every unit, worst
  in the fetch scheduler (−1,293 ps). Two earlier runs gave 2,839 ps, with
  the latest path inside the fetch scheduler's run engine, and 2,933 ps,
  with it from ``m_axi_arready`` into the fetch scheduler. A register for
  the job signals at each cluster's border has not been tried. The ready of
  the read clients still comes from AR issue in the same cycle. A register
  slice at the read arbiter's output cut that path but lowered
  ``top-top_perf_gqa`` from 75.5% to 73.2% (seed 1) and from 76.4% to 74.6%
  over seeds 1 to 3, so it was taken out.

3. Failing Tests
----------------

The following tests fail and are kept outside ``make test``.

- ``top-top_perf_gqa`` (``make perf``) fails on the bandwidth miss of
  section 2. ``top-top_perf_scattered`` passes with seed 1 but misses the
  target with seed 2, so it stays in this list.

4. Weaknesses
-------------

- The block's clock carries 50 ps of uncertainty on hold as on setup, and
  ``syn/bsk_unit.sdc`` keeps it. At the BC corner nearly every path of one
  gate between registers misses that, so the router pads them with buffers.
  In ``make pnr`` the timing repair buffers, 84% to 89% of them for hold,
  made up 28% (threshold, 47,021 of 169,234) to 46% (command processor
  in its earlier layout, 34,152 of 74,989) of the routed cells. In the lane array and the V unit
  the hold repairs reported 80,469 and 99,074 buffers inserted, 22% and 19%
  of their routed cells. A smaller hold uncertainty for the routed clock
  tree has not been set.
- ``syn/bsk_unit.sdc`` leaves the hold of paths from an input straight to an
  output (``set_false_path -hold``) to the block, where nothing times it yet.
  These paths are the reset terms of the valid and ready outputs. The
  virtual clock of the ports has one latency that spans the clock trees of
  both corners, and with it the writeback read such paths as hold misses of
  up to 51 ps at the BC corner in a run before the exception.
- ``make pnr`` lays out units with ``fakeregfile_128x64`` against a copy of
  the platform's abstract whose M4 supply straps are cut back to start
  96 nm inside the pin edge instead of 48 nm (``pnr/macro_lef.py``), as the
  platform's ``fakeregfile_32x46`` already has them. In the kit's abstract
  78 of the 210 signal pins share a height band with a strap only 24 nm
  away, where M4 needs 72 nm from metal 25 nm or wider, so any wire on such
  a pin is a violation. The V unit's first layout used the kit's abstract
  and had 5,450 violations after its fifth pass, when it was stopped by
  hand to leave time for the second. Of these, 3,755 lay at pins of its 40
  ``fakeregfile_128x64`` that are 24 nm or less in height from a strap,
  and 41 at its 164 ``fakeregfile_32x46``. Its second layout, with the
  copies, routed without a violation. The writeback's earlier layout had 8
  of these macros with the kit's abstract and no violation, and the reason
  has not been found. A real register file's abstract must keep this
  spacing, and the layouts are only valid for a macro that does.

- The equivalence jobs of the softmax, the V unit and the writeback use
  ``golden_x: dont_care``, because their references hold an x constant. The
  netlist may give any value there. The source of the x constants of the V
  unit and the writeback in the RTL has not been traced.

- In the large build each read port carried data on only 17.6% and 21.0% of
  the cycles of its key windows (``make perf``, ``top_perf_ports_large``,
  four 4,096-token jobs with a group of 16, two clusters on each port,
  200-cycle memory). No target is set for the large build, and the cause has
  not been analysed.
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
- Translated bursts of a read port reach AR issue in one queue. A stream
  whose reorder space is full, for example because its key beats wait on the
  lanes or on the slot gate, therefore holds back the key and value bursts of
  the other streams of its port. Block-table fills return through the
  reorder order of port 0's first stream, so a key beat of that stream that
  waits on its lanes delays every translation fill. Both were seen in the
  lane hold round of ``make unit-fetch_sched``, which scores 400 cycles
  late, and they are why that round holds beats on one cluster only. Their
  effect on bandwidth has not been measured.
- On a 131,072-token job of the grouped decode profile (``make
  top-top_perf_long``, 200-cycle memory) read port 0 carried data on 54.8% of
  the key-phase cycles, against 77.2% for the 4,096-token job of
  ``top-top_perf_gqa`` in the same build. The translation cache answered
  19,997 lookups with 348 misses (98.3% hits), while the job's block table
  spans 128 lines of 16 entries, so about 220 lines were read more than once.
  No target is set for long jobs, and the cause of the lower ratio has not
  been analysed.
- The value-path stall cycles of the bandwidth job are counted by
  VALUE_STALLS but not reported by ``make perf``.
- While an APPEND_WRITE record waits to be passed on, responses to output
  and record writes wait as well, because the write arbiter lowers the shared
  ``m_axi_bready`` for both sources. This cannot deadlock, because neither
  the fault merge nor the fault buffer waits for a write response. The merge
  serves its four sources in rotation and the buffer takes a record in every
  cycle except one that takes a descriptor fetch fault or a failed fault ring
  write. The record is therefore taken within six cycles: three for the other
  sources, one for a descriptor fetch fault, one for a failed fault ring
  write whose response was taken before the wait began, and its own. This
  bound was found by reading the RTL and has not been measured. Writeback
  itself no longer lowers ``m_axi_bready``, so append responses do not wait
  for its RECORD_WRITE records.
- A trial fault that leaves a fill sent in the flip cycle of an invalidate
  unmarked as stale was not caught by the translator bench. The bench memory
  reads a line when it accepts the fill, which is after the host's rewrite,
  so such a fill returns the new entry and the fault may have no visible
  effect. It breaks rule 9 of section "Invalidate and Lookups" all the same.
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
- Seven cover points of ``make coverage`` are not hit. They are cover
  statements of the formal harnesses in their simulation benches: six of the
  fetch completeness harness (a buffer wrap, a reused read ID, the progress
  window and others that the bench, which runs the harness at full sizes,
  does not reach) and one of the soundness harness. Every cover point of the
  top level is hit. CI runs ``make coverage``, whose top-level cases are
  only those of the test plan's cover-point table. ``make coverage-full``
  runs every small-build case and is outside CI.
- The simulator draws the random start state of a two-state run when it
  builds the bench, so runs of different seeds cannot share a build. The
  top-level cases of a build share one build per seed, but each unit bench
  is still built four times (three seeds and the four-state run), and each
  mutant twice.
