.. known_issues.rst : open items of this release

Known Issues
============

Every item below is a missed target, a feature or check not yet done, a test
that fails, or a weakness found by a probe or by reasoning. ``make test``
reads this list: a test named here in double back-quotes may fail without
failing the suite. Such tests are listed in section 3.

1. Not Done
-----------

1.1 Layout
~~~~~~~~~~

- ``make pnr`` lays out the small build unit by unit, and the whole target,
  which runs every unit in one go, has not been run. The softmax,
  scoreboard, threshold unit, V unit and lane core are laid out under the
  unit budget of this release and meet every criterion. So are the
  translator, the command processor, the writeback, the glue unit and the
  fetch scheduler on their final RTL. The block is never assembled, so no
  run times a path across units as a whole, and synthesis leaves the reset
  out of timing.
- The large build is laid out unit by unit by ``make pnr-large-<unit>
  equiv-large-<unit>``, and every unit of the large build has parameters
  apart from the small build's. Under the present unit budget every unit
  is laid out on its final RTL, and nine of the ten meet every criterion.
  The fetch scheduler misses setup at WC (section 2).
- The routed netlists of ``make pnr`` have not been simulated. The
  gate-level runs (``make gls``, ``make gls-large``) take the synthesized
  netlists of both builds without timing, with the reset check and one
  top-level case each, and the survivor monitor cannot be bound in a
  netlist, so survivors and scores are not compared there. ``make gls`` was
  last run on the netlist of commit 284e82e and ``make gls-large`` on that
  of the release before the timing round, so neither holds the scheduling
  rules of the fetch window.

1.2 Proofs
~~~~~~~~~~

- Fetch completeness (``make formal-long``, tasks of ``fetch_complete.sby``)
  is proved at 1 stream, 2 read IDs, 16 reorder beats and 2 data bits by
  1-induction, split into five group tasks and sixteen entry tasks. On the
  final RTL the harness needed two more invariants, which tie the reorder
  buffer's registered slot lookup and each read ID's slot address to the
  burst as issued. With them the five group tasks and the sixteen entry
  tasks pass on this RTL, each run alone by its task script. The harness
  builds AR issue with one issue lane, no fill reserve and each record as
  its own read credit, so the read port's per-ID read lists, the 64 credits
  freed at a read's last beat against 128 burst records, the key and value
  lanes of a stream and the reorder beats kept for fills are not in the
  proof. At 2
  streams and 32 beats the ``ids``, ``windows``, ``stages`` and
  ``progress`` groups passed on the RTL before the scheduling rules,
  ``large_watch`` was stopped undecided after 32 minutes, and the 32 entry
  tasks and ``large_bmc`` were not run. ``fetch_complete:large_watch`` and
  ``fetch_complete:small_bmc`` may stop undecided at their limits in ``make
  formal-long``.
- The invalidate proof and the invalidate drain bound are unbounded (tasks
  ``induction`` and ``drain_induction`` of ``invalidate.sby``, k-induction
  with invariants), but only at the sizes of the harness: one cluster, two
  cache lines, two fills and 32 table entries. The append proof is bounded
  on the final RTL (``append:deep``, depth 40). Its 4-induction with
  invariants at two table slots passed on the append unit before the
  unit's timing change (registered row capture and single-select intake
  registers) and fails its induction step on the final RTL with its base
  case passing (``make formal``, assertion at line 625 of the harness), so
  an invariant no longer holds for the changed registers. The task runs in
  the long set until its invariants follow the RTL, and
  ``append:induction`` is expected to fail there. The simulation checker of
  the translator holds the drain bound at the product's sizes. The
  invalidate BMC task is in the long set, because it stopped at a 20-minute
  limit in step 13 on the shared machine, and ``invalidate:bmc`` may stop
  undecided at its one-hour limit in ``make formal-long``. Since the harness
  drives the fill arrival, a fill returns a cycle later at the earliest, and
  the task passed in 66 s. It has not been moved back to the ``ci`` set.
- The quiesce, abort and fence bounds (tasks of ``quiesce.sby``) hold for
  queue control and dispatch, with the descriptor fetch, arbiter and record
  writer replaced by assumptions. The command processor's checker holds all
  three bounds in every simulation.
- Pruning soundness is proved by lemmas. The scoreboard's final filter
  lemma (``make formal-long``, task ``soundness:filter``) is checked by BMC
  to 16 cycles only, at 4 slots and for one watched lane, and no induction
  was written for it. The query loader's lemma covers any sequence of jobs,
  stops and read errors, but only one row beat at head dimension 128.
- ``make formal`` runs in CI with the 20 tasks of the ``ci`` set of
  ``formal/tasks.txt``. The lane tasks, the fetch completeness tasks,
  ``bound_pdr_full``, the append cover and induction, the final filter tasks and the
  invalidate BMC task run only with ``make formal-long``, which has not
  been run as a whole in this release.

1.3 Fetch window
~~~~~~~~~~~~~~~~

- Four rules of the schedule model are not built (section "Scheduling
  Policies" of the microarchitecture document): the likely bit, which needs
  a compare of each pair's bounds against a point of its range in every
  lane, the last tile's runs two planes ahead, which raised the scattered
  job's discarded beats to 8.6% in a trial, value reads held back while a
  key run is ready, and a weight buffer of four tiles, which would add 24
  register-file tiles to each cluster.
- A lookahead read of a sector that dies while the read still waits ahead
  of AR issue is not dropped there, as the fetch window's rules ask. It is
  read and its beat is discarded by the lanes, and it counts among the
  discarded beats of ``make perf``. Dense and sure lookahead issue a
  sector's later planes long before the results of its earlier ones, so
  few such reads would be dropped.
- Slots carry no generation and a beat is not checked against one. A
  chain's slots are kept until its last run completes, so a beat of a chain
  never meets a slot given to another sector and every beat completes the
  run it was issued in. A lookahead run covers exactly its parent's
  sectors, so two runs of different chains are never merged.
- The fetch scheduler's slot gate still holds a key beat while two beats of
  one slot are in the lanes, although the lanes forward a slot's score and
  live bits across their whole pipeline. The gate held beats for 0 to 21
  cycles in each bandwidth run, so nothing is lost by it there.

1.4 Other
~~~~~~~~~

- The mutant table holds 82 rows, 70 killed, 6 equivalent, 3 waived and 3
  whose lines are gone (``make mutants``), so it has one waiver more than the
  two allowed and three equivalences without a proof. Six rows were drawn
  over the fetch window's lines changed since the previous draw (commit
  e22f884) on the merged release, and three of them survive
  ``make unit-fetch_sched``. Row 80 drops the job start and halt terms of
  the kept translations' clear, which the idle term covers as far as the
  RTL was read, and it has no proof. Row 81 changes only which ready issue
  lane goes first, and row 85 only where the discard budget stops
  lookahead, so both change timing and discarded beats but no score, and no
  test checks either. They are waived with row 51. Rows 68, 76 and 77 are
  proved equivalent with the equivalence passes of Yosys (equiv_make,
  equiv_simple and equiv_induct) on a mutated copy of their unit by ``make
  mutant-equiv``, which runs by hand and not in CI. These are not eqy
  proofs, because eqy took five to eight minutes to partition each unit and
  had proved 2,839 of the translator's 13,178 partitions after eight more.
  Rows 70 and 71 are argued from the RTL only. Row 70 leaves the lane
  array's select copies apart from the RTL's after a reset or stop, so a
  proof must show that no valid stage reads them before the next beat. Row
  71 holds only while the query elements beyond the head size are zero, as
  the query loader writes them, so it can be neither killed with a legal
  input nor proved without a miter that assumes this rule. Row 51's waiver
  rests on every reader of ``rsp_err`` qualifying it with ``rsp_valid``,
  which was not checked for the output port.
- In the large build a job that reads its block table in token order reads
  a line up to three times, because its share of three quarter-line slots
  holds less than a line. That figure is what the translator bench has
  seen, and no bound has been derived from the share rules.
- ``make coverage-full``, over every small-build case, has not been run in
  this release.
- ``.ci/run`` passed in 35.2 minutes on a clean clone of commit fb8116d,
  pinned to 6 of the 8 cores, and in 93.0 minutes pinned to the other 2
  cores at the same time. The 2-core figure is above the 45 minutes aimed
  at and leaves 27 minutes of CI's 120-minute limit on a 2-core machine.
  ``make test`` takes more than half of it (its two batches 20.5 and 31.0
  minutes on 2 cores). The run on all 8 cores alone is timed by the CI run
  of this release.

2. Missed Targets
-----------------

- Key-phase bandwidth (at least 90% of the key-phase cycles carry read
  data, 4,096 tokens, group 8, 200-cycle memory, small build). ``make
  perf`` judges 16 data draws of each profile, with bursts returned in
  issue order and, for the two profiles of the test plan, in random order
  across read IDs as well. On commit 89d63ea 31 of the 96 judged draws are
  under 90%, so the target is missed after two rounds of the fetch window.
  The figures are given in the following table.

  ==================== ======== ======= ======= ======= ===========
  Profile              Order    Lowest  Median  Highest Under 90%
  ==================== ======== ======= ======= ======= ===========
  gqa                  issue    79.0%   88.3%   93.5%   12 of 16
  gqa                  random   78.5%   87.8%   92.1%   12 of 16
  scattered            issue    69.3%   92.1%   96.9%   2 of 16
  scattered            random   63.2%   91.8%   95.8%   2 of 16
  shift_one            issue    94.4%   95.6%   96.6%   0 of 16
  shift_eight          issue    85.7%   92.7%   97.2%   5 of 16
  ==================== ======== ======= ======= ======= ===========

  The draws that miss have more survivors in their later planes, and their
  idle slots go mostly to "no ready run" and translation (gqa draw 1 and
  scattered draw 9 of the report). The three draws of the earlier release
  (91.1% to 91.9% and 90.3% to 90.5%) were among the better ones.

- Large build timing (``make synth-large``, 2,604 ps). The release was
  given two attempts. The first, on commit ebc2709, missed by 83 ps (a
  period of 2,687 ps), and the second, on commit 284e82e, was stopped
  unfinished on the shared machine, so the final RTL has no figure. The
  best figure is 2,667 ps, from the release before with only the job link
  registers at each cluster's border. The latest path of ebc2709 runs from
  the scoreboard's stall register (``stall_q``) to the lane array's stall
  input (``sb.stall``) in a cluster. The other paths of that estimate that
  miss are given in the following table.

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

  Commits 2e12563 and 284e82e take the midpoint product back to one product
  of its own operand registers, split the threshold subtraction, decode the
  ring's own term a cycle ahead and drive the V unit's valid and last
  outputs from copies of their own. The static report of ebc2709 shows
  negative slack in every unit, worst in the fetch scheduler (−5,577 ps),
  the V unit (−1,651 ps), the writeback (−764 ps, from the cluster select
  copy into the normalizer's magnitude, which needs another pipeline stage)
  and the threshold unit (−761 ps, from the lane array's stage 8 present
  bits through the commit's bus hazard, which needs the lanes to send their
  bound a cycle earlier).

- Small build timing before placement (``make synth``). On the final RTL
  the layout estimate meets the 2,604 ps clock with a period of 2,191 ps,
  but the static report before placement, which times wires by fan-out
  without buffers, still shows negative slack in the fetch scheduler
  (−924 ps, 1,303 endpoints), the top level (−88 ps, 7 endpoints) and the
  command processor (−41 ps, 1 endpoint). The fetch scheduler's path runs
  from the reorder buffer's selected entry address register (``sel_addr``)
  into the read address pins of the 32 tiles of its beat data RAM, which
  one register drives. Banking that RAM by 64 words with an address
  register per bank would cut it, but the fetch completeness harness reads
  the RAM's array by its present name. The top level's endpoints are the
  append unit's page register of its address stage (``a2_page``) from the
  slot register before it (``a1_slot``) and its owed release flags
  (``release_new``) from the intake's current slot, and the command
  processor's is the drain event register of the performance counters from
  ``m_axi_rid``. Every
  other unit meets the clock in that report, the V unit with the least
  margin (+57 ps).

- Setup of the large build's fetch scheduler at WC (``make
  pnr-large-bsk_fetch_sched equiv-large-bsk_fetch_sched``, commit 38ec282,
  four router threads). The first layout, on commit c81071d, stopped at
  pin placement, because the unit took every query row and margin of its
  four clusters as ports (165,118 pins against 91,336 places on the die's
  edge). The second, after the scheduler's query port was cut to the three
  members that it reads, routes every net with no DRC violation, meets
  hold at both corners and setup at BC (+138.3 ps), but misses setup at
  WC by 119.3 ps. The failing endpoints are the reorder buffers' bank
  registers (``bank_offset``, ``bank_index`` and ``bank_id`` of both
  ports, from −119.3 ps), ``perf_read_beats[1]`` (−114.3 ps) and
  ``slot[2].reserve_count[4]`` (−106.9 ps). The small build's scheduler,
  with one port and one cluster, meets the clock with 43.7 ps. The final
  report of the second layout was rerun alone after the disk filled up
  while it wrote its database. The routed netlist passes the equivalence
  check, which lets it give any value where the reference holds x.
- Discarded lookahead beats on a long job. The fetch window limits
  lookahead so that discarded beats stay under 5% of a job's key beats.
  On the 131,072-token job of ``top_perf_long`` (``make perf``, grouped
  profile, 200-cycle memory, commit 89d63ea) 11.6% of the key beats are
  discarded, and the port carries data on 86.8% of the key-phase cycles,
  76.7% without the discarded beats. The discard budget is a running
  estimate, which does not bound a job's final share (section
  4.1 gives the 4,096-token draws). No bandwidth target is set for long jobs.

3. Failing Tests
----------------

No case of ``make test`` is known to fail on the present RTL. ``make perf``
fails, with 31 of its 96 judged draws under 90% (section 2), and is not
part of CI.

4. Weaknesses
-------------

4.1 Bandwidth
~~~~~~~~~~~~~

- The discarded lookahead beats of 4,096-token draws pass the window's 5%
  limit on draw 1 of the gqa profile (7.3% of the window's beats in issue
  order, 7.4% in random order) and reach 5.0% in three ``shift_eight``
  draws (``make perf``, commit 89d63ea). The budget is a running estimate
  and does not bound a job's final share.
- The offset-maximum case, where every pair reaches the value path, gives
  65.7% (``make perf``, ``top_perf_offset_max``, commit 89d63ea), because
  the value reads may hold only 96 reorder beats, which keeps them below
  the MAC rate. The requirements set no target for it, and the
  microarchitecture expects about 75%.
- In the large build the read ports carry data on 71.6% of their key
  windows (``make perf``, ``top_perf_ports_large``, four 4,096-token jobs
  with a group of 16, two clusters on each port, commit 89d63ea), with
  reorder space and translation the main idle causes. No target is set for
  the large build.
- The ``shift_one`` and ``shift_eight`` profiles of ``make perf`` stand for
  jobs whose keys are uniform with a few tokens shifted toward one or eight
  query directions. They give 85.7% to 97.2%, above the 81% to 83% that
  such a job was reported to give with its own key distribution, so they
  do not reproduce that case exactly.
- ``make top-top_perf_gqa`` and the other single perf cases still run one
  draw of their profile, the first, and do not judge the spread.
- Translated bursts wait at AR issue in a key lane and a value lane per
  stream. Lookups of a port are still answered in one order, so a second
  burst of a stream whose lane is full, or a burst behind a translation
  miss, holds back the bursts behind it in that order. Block-table fills
  have four reorder beats of their own but still leave the reorder buffer
  in the order of port 0's first stream.
- The idle counters charge nothing to a cycle in which a read is issued
  with an empty backlog, because the backlog is taken after the cycle's own
  handshake. The schedule model charges such a cycle to "other". The
  translation cause also covers the fixed latency of the lookup pipeline,
  about five cycles a burst, which the model counts as no ready run.
- The performance counters take their events from a register, so they lag
  their events by one cycle. A clear drops the events of its own cycle.
- The value-path stall cycles of the bandwidth job are counted by
  VALUE_STALLS but not reported by ``make perf``.
- At H = 64 the V unit pairs only queries of opposite parity, because even
  and odd queries keep their accumulators in separate RAM banks. In ``make
  top-top_head_dims`` the two H = 64 jobs took 0.560 and 0.600 MAC issue
  cycles per kept pair, against 0.5 for two pairs every cycle.
- The V unit's drain sends at most two accumulator chunks every three
  cycles, because a chunk read is committed at the registered RAM pins a
  cycle before the chunk register can tell whether writeback takes its
  chunk. A job of group 8 at H = 128 drains its 32 chunks in about 48
  cycles instead of 32. This follows from the design and was not measured.

4.2 Timing and layout
~~~~~~~~~~~~~~~~~~~~~

- ``syn/bsk_unit.sdc`` sets 10 ps of hold uncertainty, for the variation on
  the unshared branches of the clock tree that the propagated clock does
  not model. The figure is an allowance, because the platform's libraries
  carry no derate to take it from. Under it the hold repairs inserted
  13,661 buffers in the scoreboard (18% of its 75,004 routed cells), 32,161
  in the lane core (9% of 357,721), 2,322 in the translator (5%) and 1,141
  in the softmax (4%) on the small build's layouts.
- After the clock tree the port clock of ``syn/bsk_unit.sdc`` has an early
  and a late latency that span the trees of both corners (140 ps and
  359 ps in the large scoreboard). The hold of an input is therefore
  checked from the BC tree's first arrival to a register of the WC tree,
  which asks for more delay than a check within one corner would. In the
  large build's scoreboard and glue unit the flow's hold repair stopped at
  its cap of a fifth of the instances, and the second repair of
  ``pnr/hold_repair.tcl`` raised the hold buffers to 37,891 in the
  scoreboard (36% of its 106,595 routed cells) and 43,599 in the glue unit
  (45% of 97,565), mostly on the cluster's job registers. Per-corner port
  latencies would remove most of them but are not modelled. Paths from an
  input straight to an output are timed on the clock without latency and
  are not affected.
- The RAM wrapper builds arrays of 64 words or more from
  ``fakeregfile_64x64`` tiles, and a 128-word array takes two rows of them
  with a row select behind the read data. The platform's
  ``fakeregfile_128x64`` abstract is not used, because its M4 supply
  straps start 24 nm from the pin column, where M4 needs 72 nm from metal
  25 nm or wider, so 78 of its 210 signal pins cannot take a wire. Two
  64-word tiles take 458.6 um2 where one 128-word tile took 275.2 um2. The
  mapping was checked by a simulation of the wrapper with the tile models
  against a plain array (five sizes, about 2,900 reads each), which is not
  part of ``make test``.
- The write arbiter of the append unit drives the ``m_axi_aw*`` outputs
  from a register slice, but its ``m_axi_w*`` outputs still select
  straight between the two sources by the registered data owner. Before
  the slice its write path was the latest path of the small build's
  estimate at 0 ps slack on commit 284e82e and missed by 47 and 49 ps in
  the large build's. The estimate has not been rerun since.
- The equivalence jobs of the fetch scheduler and of the large build's
  translator let the netlist give any value where the reference holds x.
  The fetch scheduler's x constant has not been traced. The translator's
  comes from the install's read of the share pointer by the oldest fill's
  owner, a 3-bit field over five shares, which synthesis reports as a read
  that can pass the end. The fill table holds owners 0 to 4 only. The
  command processor and the glue unit are listed in ``PNR_X_FREE`` of the
  Makefile, so an x finding fails their checks. Synthesis writes an if
  chain whose conditions it can prove exclusive as a select with an x
  default. A register branch whose condition repeats the reset or an
  earlier branch therefore puts an x into the reference, which is why the
  write arbiter's registers test the picked source's valid.
- The large-build layouts read copies of the five interfaces that have a
  ``GROUP`` parameter, in which the Makefile changes the default from 8 to
  16, because the interface ports of a unit synthesized as the top take the
  interface's default. A copy whose default line does not match the
  expected form stops the target.
- The scoreboard's banks read in every cycle out of reset, so that no
  request logic drives the macros' enable pins. The power of these reads
  has not been estimated.

4.3 Verification
~~~~~~~~~~~~~~~~

- ``formal/bin/run_task.sh`` lets an undecided task pass whenever its name
  appears as ``proof:task`` in double back-quotes anywhere in this file,
  also in an item that describes the task as passing.
- The threshold unit's proof (``soundness:threshold``) took 149 to 463 s of
  wall time for 58 to 74 s of CPU time on the shared machine, so its CI
  limit is 900 s.
- Two mutants of the translator's oldest-fill registers, each applied to a
  copy, survive ``make unit-bt_xlate`` with seeds 1 to 3. The first leaves
  out the load of a fill sent in the cycle in which the read pointer
  reaches its entry, which matters only for a fill answered in the cycle
  after its request, and the bench answers fills after four cycles at the
  least. The second leaves an invalidate's stale mark out of the registered
  copy, which matters only for a fill that returns in the cycle after the
  flip. Neither is in the mutant table, and no test covers either cycle.
  The translator's victim order (unused slots first, then in turn from the
  pointer) is not checked beyond its pointer staying inside its share.
- ``dv/mutants/mutate.py`` takes declarations with a typedef'd type and
  elaboration checks as candidate lines, which can only come out
  equivalent or not building. It is left unchanged so that earlier draws
  repeat.
- The fetch completeness bench directs four of its six runs to reach the
  buffer wrap and the longest release stall, and only runs 4 and 5 leave
  the watched beat random. The directed runs read the harness's own
  signals by name, so a change to those names breaks the bench.
  ``dv/bin/cov_report.py`` applies exclusions to RTL lines only.
- The lane array reloads its select copies on a reset and a stop, which no
  read needs (mutant row 70).
- The drain figures of ``make reconfig`` count from the last transfer in
  the regions an operation affects, as the testbench sees them. Where a job
  keeps reading the same pages after an invalidate has flipped the epoch,
  reads that the invalidate does not wait for count too, so the figure can
  read low. ``make reconfig`` runs the small build only.
- A job that a cluster fence returns to its queue runs with the settings
  of its new dispatch, as section "Cluster Fence" of the datasheet says.
  The rule was read from the RTL's requeue path, and no case covers a
  settings commit between the two dispatches.
- In the large build the units of a cluster see a job's start and stop a
  cycle after the fetch scheduler, because of the registers at the
  cluster's border. Only the ``_large`` cases of ``make test`` cover this
  lag.
- The simulator draws the random start state of a two-state run when it
  builds the bench, so runs of different seeds cannot share a build. Each
  unit bench is built four times (three seeds and the four-state run), and
  each mutant twice.
- The block-table fill ready of the large build once took a fill while
  port 0's fill queue was full, and the fill was lost. Only the coverage
  build's random stream of the fetch scheduler's bench reached it. Before
  the mend 6 of 48 seeds of that build failed, and two of them were traced
  to the lost fill. The bench now holds port 0's read channel so that the queue
  fills, and checks every fill taken against port 0's read channel. The
  translator checker's fill order check (every fill taken returns once and
  in order) did not fire on a copy with the old ready in seeds 1 to 3 of
  that bench, where the bench's own check did, and the reason was not
  traced. No top-level case fills port 0's queue on purpose. After the
  mend, seeds 1 to 48 of the coverage build were run once and 47 passed.
  Seed 10 failed on a bench count across a reset, which was mended in the
  bench and rerun alone, so the other four failures before the mend were
  not traced to a cause.

4.4 Design
~~~~~~~~~~

- A lookup that the translator takes in the cycle of its cluster's stop
  is removed at once, also when its line's fill had reached the read port
  before the stop. A fault of that fill, such as an invalid entry, then
  gives no record. Lookups already in the accept or cache stage wait for
  the landed fill. The port's request is not matched against the fill
  table, because the entry address is formed only at the accept edge. No
  case reaches it.
- The next invalidate starts only after the lookups that the last start
  replayed are answered and a hold of 32 cycles (``REPLAY_HOLD``) has
  passed, which assumes that a replayed lookup's run reaches AR issue within
  that hold. The Murphi models of the translator do not hold it.
- Because the next invalidate waits for the answers to the lookups that
  the last start replayed, a start written while such a lookup waits on a
  slow fill begins only when that fill has returned and 32 cycles more
  have passed (about 1,530 cycles after the write with a 1,500-cycle
  fill). A client that never takes a replayed answer holds the next start
  for ever, as it held the running invalidate's completion before.
- The translator bench skips its check that a waiting invalidate starts
  on time while any lookup taken before the last flip is unanswered,
  because its model of the start gate is coarser than the RTL's. The
  Murphi message model runs with two invalidate commands in ``make
  model``. A copy with three found no error but took 434 s on two
  threads, past the five-minute limit.
- A unit port that gains a combinational term becomes a feed-through that
  its constraint fragment may not budget, and nothing checks the
  feed-through list of synthesis against the fragments. Such a path shows
  only as a miss in layout.

- The counts of dropped and replaced translations owed to the translator
  are 8 bits wide. A port keeps at most 128 entries, so one flip fits, but
  a read that stays in flight while many tiles open behind it could in
  principle overflow the open bank. The fetch scheduler checker asserts
  that both banks stay below 200, and no case reaches that.
- While an APPEND_WRITE record waits to be passed on, responses to output
  and record writes wait as well, because the write arbiter lowers the
  shared ``m_axi_bready`` for both sources. This cannot deadlock, because
  neither the fault merge nor the fault buffer waits for a write response,
  and the record is taken within seven cycles. The bound was found by
  reading the RTL and has not been measured.
