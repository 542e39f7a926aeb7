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
  out, because its RTL was being changed. The lane core and the glue unit
  were laid out on the RTL of commits c6ddaf3 and 9f170b2, and the other
  units on the RTL of the release before the timing changes of the other
  units, and none of those has been repeated on the later RTL. The whole
  ``make pnr`` target, which lays out every unit in one run, has not been
  run. A path that crosses a unit border is timed in layout only against the port
  budget of ``syn/bsk_unit.sdc`` (40% of the period on each side, a quarter
  for the reset), and across the whole block only by the estimate of
  ``make synth``.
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
  made two attempts, and no further attempt was made.

  Since that run the scoreboard selects its read address from a registered
  request of the lanes without the stall term, and the lane array selects
  its key bits with one-hot copies of the beat index. ``make synth`` has not
  been run again. Synthesis of each unit alone, the synthesis step of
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

- Layout of the fetch scheduler (``make pnr``, ``bsk_fetch_sched``). Its two
  layouts of the previous release, with 36 ``fakeregfile_128x64``, did not
  converge in detailed routing and ended with 3,809 and 4,233 violations,
  nearly all on M4 at the macro pins. The cause is that macro's abstract
  (see the weakness on register-file tiles in section 4), which the RAM
  wrapper no longer uses. The unit was not laid out in this release,
  because its RTL was being changed, so it has no figure on the current
  tiles.

- Setup of the fetch scheduler at the WC corner, seen after global routing
  in both layouts of the previous release (``make pnr``,
  ``bsk_fetch_sched``). The worst path, at
  −382 ps and −381 ps, runs from the job descriptor input
  (``job[0].job[945]``) through the run engine, the key request and the read
  arbiter to the value run's ready output (``vrun[0].req_ready``). A path from input to output has 20%
  of the period under ``syn/bsk_unit.sdc``. Synthesis of the unit alone
  reports the same kind of path (``job[0].job[914]`` to
  ``query_rd[0].req_ready``) 292 ps short. Registering the key request
  ahead of the arbiter, or taking the job fields from a register in the
  unit, would take the job port off the ready outputs.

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
  2,604 ps clock by 63 ps, a period of about 2,667 ps, in the run on this
  release's RTL. Its latest path runs inside the V unit, from the MAC's
  accumulator valid register to the unit's ``acc`` output. The run before gave
  2,834 ps with its latest path from the dispatch's stop register of a cluster
  into that cluster's lane array, which the registers of the job link at each
  cluster's border now cut. Among the top-level paths of the estimate, which
  end at unit ports, the worst, at −46 ps each, run from a cluster's
  registered job context into the threshold unit's offset, from the
  scoreboard's stall register into the lane array, and inside the fetch
  scheduler. The estimate does not give the slack of whole paths across unit
  borders. The static report before placement shows negative slack in every
  unit, worst in the threshold unit (−1,234 ps, from the oldest tile index
  through the commit's selects into ``m_valid``) and the fetch scheduler
  (−1,130 ps). A register copy of the offset per tile in the threshold unit,
  and the commit's selects registered a cycle ahead, have not been tried. Two
  earlier runs gave 2,839 ps, with the latest path inside the fetch
  scheduler's run engine, and 2,933 ps, with it from ``m_axi_arready`` into
  the fetch scheduler. The ready of the read clients still comes from AR issue
  in the same cycle. A register slice at the read arbiter's output cut that
  path but lowered ``top-top_perf_gqa`` from 75.5% to 73.2% (seed 1) and from
  76.4% to 74.6% over seeds 1 to 3, so it was taken out.

3. Failing Tests
----------------

The following tests fail and are kept outside ``make test``.

- ``top-top_perf_gqa`` (``make perf``) fails on the bandwidth miss of
  section 2. ``top-top_perf_scattered`` passes with seed 1 but misses the
  target with seed 2, so it stays in this list.

4. Weaknesses
-------------

- ``syn/bsk_unit.sdc`` sets 10 ps of hold uncertainty, for the variation on
  the unshared branches of the clock tree that the propagated clock does not
  model. The figure is an allowance, because the platform's libraries carry
  no derate to take it from. Under it the hold repairs of the scoreboard
  inserted 20,385 buffers (27% of its 75,634 routed cells), those of the
  V unit 28,767 (6% of 452,892) and those of the lane core 32,161 (9% of
  357,721). With 50 ps the V unit's layout of the
  previous release had 99,074 (19%).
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

- The equivalence jobs of the softmax, the V unit, the writeback and the
  glue unit use ``golden_x: dont_care``, because their references hold an x
  constant. The netlist may give any value there. The two reads that could
  pass the end of an array in the glue unit are gone. The fault merge no
  longer indexes its request vector, and the append writer's plane select
  reads an element padded to 16 bits (its plane count wraps at 11, so that
  read never passed the end). The glue's reference still holds x constants,
  as the default of nine selects that feed registers of the append unit
  with a reset and an enable (the intake's packet state on ``take`` and the
  writer's loader on its buffer read), so its job keeps ``dont_care``.
  Whether such an x can reach a register's input has not been traced, and
  neither has the source of the x constants of the V unit and the
  writeback.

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
  write. The record is therefore taken within seven cycles: one for the
  merge's grant register to reach its source, three for the other sources,
  one for a descriptor fetch fault, one for a failed fault ring write whose
  response was taken before the wait began, and its own. This bound was
  found by reading the RTL and has not been measured. Writeback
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
  top level is hit. ``make coverage`` is outside CI, because its last run
  took 51 minutes on the shared machine, beyond the half hour that CI aims
  at together with the other targets.
- The scoreboard's banks read in every cycle out of reset, whether or not
  the lanes or retirement asked for a word, so that no request logic drives
  the macros' enable pins. The power of these reads has not been estimated.
- In the large build the units of a cluster see a job's start and stop a
  cycle after the fetch scheduler, because of the registers at the
  cluster's border. The small build has no such registers, so only the
  ``_large`` cases of ``make test`` cover this lag.
