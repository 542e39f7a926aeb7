.. known_issues.rst : open items of this release

Known Issues
============

Every item below is a missed target, a feature or check not yet done, a test
that fails, or a weakness found by a probe or by reasoning. ``make test``
reads this list: a test named here in double back-quotes may fail without
failing the suite. Such tests are listed in section 3.

1. Not Done
-----------

- ``make pnr``, the equivalence check of a routed netlist, and the gate-level
  run of the synthesized netlist have not been run, so neither build is signed
  off.
- The quiesce bound (``make formal``, tasks of ``quiesce.sby``) holds for
  queue control and dispatch only, with the descriptor fetch, arbiter and
  record writer replaced by assumptions. It does not cover a queue that is
  also aborted, nor the fence and invalidate drains.
- A quiesce can wait on the write request of a completion record. Once a
  record of a job that finished writeback, or was stopped by an error, has
  left its cluster, the queue counts as affected until the record writer's
  request is accepted, so the done bit waits on the write channel although
  the queue holds no job that the quiesce stops. The datasheet requires done
  at once in that case. The quiesce proof counts this wait as one the
  environment controls.
- Fetch completeness (``make formal``, tasks of ``fetch_complete.sby``) runs
  at 4 read IDs and 16 reorder beats per stream, with the invariants that
  1-induction needs, but the induction tasks ``small`` and ``large`` were
  stopped undecided (17 minutes in the last round, 30 minutes in the
  longest run), so the property is not proved. The bounded tasks
  (``small_bmc``, ``large_bmc``, depth 14) were stopped with no failure in
  the first 13 and 12 steps, and ``large_cover`` before its last cover. Even
  depth 14 does not reach a head wrap of the reorder buffer, a delivered
  beat on a reused read ID or a firing of the progress bound, so the bounded
  result does not cover every behaviour.
- The settings proof (``settings.sby``) runs with 4 clusters and 8 queues,
  and the quiesce proof (``quiesce.sby``) with 8 queues, which are product
  counts, so neither runs at reduced sizes. The other harnesses do. This was
  read from the harnesses, not rerun.
- Pruning soundness is proved by lemmas, except the query loader's lemma,
  which passes bounded at depth 20 with no argument yet that this depth covers
  every load. The scoreboard's final filter and the report of a slot that
  holds a protected pair as live are not proved.
- The append proof (``append:prove``, ``append:deep``) and the invalidate
  proof (``invalidate:bmc``) pass bounded at depths 24, 40 and 14. An
  unbounded run of the invalidate harness with ABC's pdr stopped with an
  error while the design was written as an AIG.
- ``make formal`` is not in CI. Its tasks took about 116 minutes one after
  another on a loaded machine. The proofs were run on their own branch before
  the final merge of the other units, and ``make formal`` has not been run as
  a whole on this release since.
- ``make synth`` has not been run since the writeback was changed to round
  exactly. A synthesis of the normalizer alone gave 23,340 registers against
  10,711 before, and 18,282 against 10,521 um2.

2. Missed Targets
-----------------

- Read port data ratio in the key phase, target at least 90% (``make perf``,
  4,096 tokens, group 8, H = 128, 200-cycle memory), missed by both
  profiles: 77.2% with the grouped decode profile and 87.6% with the
  scattered-survivor profile. The same cases run by the simulator with
  seeds 2 and 3 gave 74.1% and 77.2% (grouped) and 86.8% and 88.9%
  (scattered), so the figure moves by a few points with the memory's return
  order. On the scheduler's own branch, before the testbench changes of the
  append, invalidate and large-build work were merged, the same target gave
  78.9% and 91.9%. The read memory model's latency and return rules did not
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
  offset-maximum figure is 73.4%. ``top-top_perf_gqa`` and
  ``top-top_perf_scattered`` fail on this miss.
- Small build timing rests on the synthesis tool's layout estimate
  (``make synth``, met with 44 ps to spare). Its static report before
  placement, which times wires by fan-out without buffers, still shows
  negative slack. The worst endpoints by unit are given in the following
  table.

  ================== ============ ==============================================
  Unit               Worst slack  Cause
  ================== ============ ==============================================
  V unit             −5,892 ps    Address, enable and data pins of the 41
                                  tiles of each accumulator bank, the drain
                                  and rescale bank select, the forwarding
                                  compare and the MAC operand registers
  Fetch scheduler    −2,452 ps    Reorder buffer head and write index into
                                  the 256-entry ID and index arrays, run
                                  engine tables
  Scoreboard         −1,906 ps    Slot pool counters from the fetch
                                  scheduler's tile allocation index, and the
                                  score RAM address pins
  Lane array         −1,690 ps    Write slot into the 32 score RAM tiles, and
                                  the beat index that selects every lane's
                                  key bits
  Command processor  −1,679 ps    Descriptor address from the queue index,
                                  dispatch and queue control tables
  Writeback          −1,352 ps    Beat buffer pointers from ``m_axi_wready``,
                                  write ID table, normalize stages
  ================== ============ ==============================================

  These need registered copies of the selects and RAM addresses per group of
  tiles, which were not made in this release.
- Large build timing (``make synth-large``): the layout estimate misses the
  2,604 ps clock. Of two runs the first gave 2,839 ps, the best figure, with
  its latest path inside the fetch scheduler's run engine. The second gave
  2,933 ps with its latest path from ``m_axi_arready`` into the fetch
  scheduler.

3. Failing Tests
----------------

The following tests fail and are kept outside ``make test``.

- ``top-top_perf_gqa`` and ``top-top_perf_scattered`` (``make perf``) fail
  on the bandwidth miss of section 2.

4. Weaknesses
-------------

- In the large build each read port carried data on only 18.8% and 22.3% of
  the cycles of its key windows (``make perf``, ``top_perf_ports_large``,
  four 4,096-token jobs with a group of 16, two clusters on each port,
  200-cycle memory). No target is set for the large build, and the cause has
  not been analysed.
- At H = 64 the V unit pairs only queries of opposite parity, because even and
  odd queries keep their accumulators in separate RAM banks. A slot whose
  remaining kept pairs all lie in queries of one parity takes one cycle per
  pair. The value-phase rate at H = 64 has not been measured since.
- The accumulator chunk sent to writeback comes from the accumulator RAM's
  read register through a bank multiplexer, not from a flip-flop.
- The threshold unit's per-tile bound table (4,352 bits in the small build,
  8,704 in the large) is above 4,096 bits and is kept in flip-flops.
- The slot gate that holds a third beat of one slot is reached only in the
  tail of a job with lookahead on. In ``make unit-fetch_sched`` it held beats
  twice with seed 1 and never with seeds 2 and 3, and no test forces a hold.
  Without the gate the same bench reported a slot with three beats in flight.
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
  and record writes wait as well, and the other way round, because
  ``m_axi_bready`` is shared. Each wait lasts only until the command
  processor takes the record.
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
- ``bsk_fetch_sched.sv``, ``bsk_tile_ring.sv``, ``bsk_run_engine.sv``,
  ``bsk_cmd_proc.sv`` and ``bsk_writeback.sv`` are just over the 600-line
  split rule.
- The coverage figures of the README were measured before the append unit
  and the invalidate command joined the top-level runs, and ``make coverage``
  has not been run since.
