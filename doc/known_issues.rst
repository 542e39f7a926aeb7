.. known_issues.rst : open items of this release

Known Issues
============

Every item below is a missed target, a feature not yet built, a test that
fails, or a weakness found by a probe or by reasoning. ``make test`` reads
this list: a test named here in double back-quotes may fail without failing
the suite.

Every item below is a missed target, a feature not yet built, a test that
fails, or a weakness found by a probe or by reasoning. ``make test`` reads
this list: a test named here in double back-quotes may fail without failing
the suite. Such tests are listed in section 4.

1. Features Not Built
---------------------

The following parts of the specification are not in this release.

- The top-level invalidate cases (top_stale_fill, top_epoch_replay,
  top_fill_epoch_count and top_xlate_pipe_sweeps) are not yet written. The
  invalidate command is built and runs in the translator bench
  (``make unit-bt_xlate``).
- The top-level append tests derived from the Murphi models
  (top_append_race, top_fork_append, top_dropped_packet) and top_fence_park
  are not written yet. The append unit is built and has its own bench.
- ``make pnr``, the equivalence check of a routed netlist, and the gate-level
  run of the synthesized netlist have not been run.

2. Missed Targets
-----------------

- ``make formal`` is not in CI. Its tasks took about 116 minutes one after
  another on a loaded machine, against a CI budget of half an hour for
  everything. The figures are in ``formal/README.rst``.

- The fetch-completeness tasks (``make formal``, ``small`` and ``large``)
  pass bounded at depth 14, which does not reach a wrap of the reorder buffer
  or the progress assertion, so fetch completeness is not proved. The
  harness still builds the reorder buffer and AR issue unit at full size, and
  the invariants for an induction have not been written.

- The query loader task (``make formal``, ``loader``) is bounded at depth 20.
  No argument is given yet that this depth covers every load, so the margins
  and visible ends that the pruning soundness proof builds on are proved
  only for loads that finish within it.

- No proof that a quiesce finishes within a bound exists. The bound depends
  on the descriptor read latency and on how long a cluster takes to become
  idle after a stop, and no harness with those limits has been written.

- Not proved: that a slot holding a protected pair is reported live to the
  scheduler, and the final filter of the scoreboard. The simulations and the
  soundness checker cover them.

- Timing rests on the synthesis tool's layout estimate (``make synth``, met
  with 44 ps to spare for the small build). Its static report before
  placement, which times wires by fan-out without buffers, still shows
  negative slack, so the clock is not signed off until ``make pnr`` runs. The
  lane stall and the accumulator clear no longer appear there. The worst
  remaining endpoints by unit are listed below, each with the nets that
  cause them.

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

  The fetch scheduler, scoreboard pool path and command processor entries
  belong to their designers. The V unit, lane array and writeback entries
  need registered copies of the selects and RAM addresses per group of
  tiles, which were not made in this release.
- Large build timing (``make synth-large``): the layout estimate misses the
  2,604 ps clock. Two runs were made. The first gave 2,839 ps, the best
  figure, with its latest path inside the fetch scheduler's run engine. The
  second, after the head-size copies, gave 2,933 ps with its latest path from
  ``m_axi_arready`` into the fetch scheduler.
- At H = 64 the V unit pairs only queries of opposite parity, because even and
  odd queries keep their accumulators in separate RAM banks. A slot whose
  remaining kept pairs all lie in queries of one parity takes one cycle per
  pair. The value-phase rate at H = 64 has not been measured since.
- The accumulator chunk sent to writeback comes from the accumulator RAM's
  read register through a bank multiplexer, not from a flip-flop.
- ``formal/soundness/bsk_soundness_fv.sv`` drives the new stall copies of the
  scoreboard port, but ``make formal`` has not been run since.

3. Failing Tests
----------------

The following tests fail and are kept in the suite.

- ``top-top_bus_counters_large``: KEY_DATA_BEATS and VALUE_BEATS count one
  event per cycle, so they read low when two clusters take a beat in the same
  cycle. With two clusters on each port the bus showed 9,451 key beats and
  8,448 value beats where the counters read 7,252 and 7,587. The
  requirement is that every beat is counted, and the datasheet's paragraph on
  this limitation goes with the fix. KEY_CYCLES_Pp and KEY_BEATS_Pp of both
  ports equal the bus in the same run.
- ``top-top_perf_ports_large`` (``make perf``, outside CI) fails on the same
  two counters.
- ``top-top_fence_quiesce_large``: DRAIN_CYCLES reads 1 after a fence, where
  the bus shows 9 cycles from the last read beat of the fenced job to the
  fence_done interrupt. In ``top_fence_restart_large`` it also reads 1 where
  the bus shows 17 and 9 in its two runs, and a beat trace of an earlier
  form of that case (a 3,000-token job, 14 cycles) showed no read beat of
  any kind on either port in those cycles. The counter must count from the last
  affected read's return. The fence itself completes well inside its
  1,000-cycle bound.

4. Weaknesses
-------------

- In the large build each read port carried data on only 18.5% and 22.2% of
  the cycles of its key windows (``make perf``, ``top_perf_ports_large``,
  four 4,096-token jobs with a group of 16, two clusters on each port,
  200-cycle memory), against 73.5% for one job of the small build. No target
  is set for the large build, and the cause has not been analysed.
- Read port data ratio in the key phase, target at least 90% (``make perf``,
  4,096 tokens, group 8, H = 128, 200-cycle memory), missed by the grouped
  decode profile. The scattered-survivor profile meets it at 91.9%. The gqa
  profile gave 71.9% and 73.5% in the first build and 78.9%, its best figure,
  with the tail lookahead of the revised fetch window. The other rules of the
  revised window (a reorder-beat cap for long runs, late runs of every open
  tile by age, earlier tile opening, 192 to 512 slots, 8 open tiles) lost in
  the schedule model (``make sched-model``), so no second RTL attempt was
  made. In the model's gqa job, with the tail lookahead, the idle cycles of
  the key phase are about 700 with no ready run while the last tiles' chains
  run, 350 with a full reorder buffer, 250 waiting for a translation fill and
  140 with every read ID in use, against a window of about 7,000 cycles. The
  offset-maximum figure is 73.7%. The bus and the block's KEY_CYCLES and
  KEY_BEATS counters agree exactly. ``top-top_perf_gqa`` fails on this miss.

- Invalidate proof (``make formal``, tasks ``invalidate:bmc`` and
  ``invalidate:cover``): passes, but bounded at 14 cycles. An unbounded run
  with ABC's pdr stopped with an error while the design was written as an
  AIG, so no unbounded result exists.

- Pruning soundness proof (``make formal``, tasks ``lanes``, ``lanes_narrow``
  and ``threshold``): undecided, so failed. The lane array task found no
  counterexample in steps 0 to 10 and did not finish step 11, the first prune
  decision, in 55 minutes. The threshold task was clean to step 7. The loader
  part passes to depth 20, and the fetch-completeness proof passes to depth 14
  in both port configurations. ``make formal`` is therefore not in CI. The
  same property runs as a bound checker in every simulation. The reorder
  buffer and AR issue take their read IDs and buffer beats as parameters, so
  the proofs can run them at small sizes. The threshold unit still takes its
  sizes from the package.

- The write arbiter between writeback and the append unit runs only in the
  top-level cases, and none of them sends append packets yet, so bursts of
  the two sources have not been interleaved in simulation. Its mutants are
  not drawn, because the append unit bench does not contain it.
- ``m_axi_bready`` is a function of ``m_axi_bid``, because a response with
  the append ID waits while an APPEND_WRITE record is pending and other
  responses do not. AXI4 allows this, but some interconnects expect a ready
  that does not depend on the payload.
- The synthesis figures in the README were measured before the append unit,
  its 64 × 512 packet buffer and the write arbiter were added, and
  ``make synth`` has not been run since. The macro count of 130 in the
  microarchitecture is counted from the RAM table, not measured.
- The top-level testbench still accepts an output element 1 BF16 ulp from the
  model, although the datasheet requires the correctly rounded value. The
  writeback unit bench compares every element bit for bit. In the top-level
  cases top_rounding_ties, top_main_offset_max, top_dr3_float64,
  top_long_context_weights and top_extremes none of the 10,752 elements was
  at 1 ulp.
- The exact rounding added a 9 × 46 multiplier and a 60-bit compare to each
  of the 32 element lanes of the writeback, and three pipeline stages. The
  unit was synthesized on its own, not in ``make synth``, which has not been
  run since.
- The drain figures of ``make reconfig`` count from the last transfer in
  the regions an operation affects, as the testbench sees them. Where a job
  keeps reading the same pages after an invalidate has flipped the epoch, as
  in top_inv_all_traffic, reads that the invalidate does not wait for count
  too, so the figure can read low. The block's DRAIN_CYCLES counter is not
  compared with the bus. ``make reconfig`` runs the small build only.
- The read-ID request table of AR issue (8,384 bits a port) is kept in
  flip-flops. It is read at three points (reorder-buffer release and the key
  window's AR and R lookups of the kind), so a one-read RAM needs the kind and
  stream split into a separate flip-flop table first. This was not done.
- The slot gate that holds a third beat of one slot is reached only in the
  tail of a job with lookahead on. The scheduler checker prints its hold count
  as ``gate_holds``. In ``make unit-fetch_sched`` it held beats twice with seed
  1 and never with seeds 2 and 3, and no test forces a hold. Without the gate
  the same bench reported a slot with three beats in flight.
- No top-level case sends append packets yet, so the append unit and the
  real writeback have not shared the write port in simulation. The append
  unit bench runs the write arbiter against a model of writeback that issues
  one burst at a time with its data presented beside the address.
- While an APPEND_WRITE record waits to be passed on, responses to output
  and record writes wait as well, and the other way round, because
  ``m_axi_bready`` is shared. Each wait lasts only until the command
  processor takes the record.
- The synthesis and coverage figures in the README were measured before the
  append unit, its 64 × 512 packet buffer and the write arbiter were added.
  Neither ``make synth`` nor the full ``make coverage`` has been run since.
  The macro count of 130 in the microarchitecture is counted from the RAM
  table, not measured.
- A trial fault that leaves a fill sent in the flip cycle of an invalidate
  unmarked as stale was not caught by the translator bench. The bench memory
  reads a line when it accepts the fill, which is after the host's rewrite, so
  such a fill returns the new entry and the fault may have no visible effect.
  It breaks rule 9 of section "Invalidate and Lookups" all the same.
- ``rtl/fetch/bsk_fetch_sched.sv`` is about 900 lines, past the 600-line split
  rule, and ``bsk_tile_ring.sv`` and ``bsk_run_engine.sv`` are just over it.
- ``bsk_tile_ring.sv``, ``bsk_run_engine.sv`` and ``bsk_bt_xlate.sv`` are
  just over the 600-line split rule.
4. Failing Tests
----------------

- ``unit-writeback``, seed 2, large build. The writeback changes its job-done
  report while it waits for ready (assertion ``done_hold``). At 31,265 ns the
  done for cluster 2 is offered and not taken, and in the next cycle the done
  for cluster 1 is offered in its place and taken, before cluster 2 is offered
  again. A valid report must hold its cluster and write_error until it is
  taken. Seeds 1 and 3 to 6 pass in the simulator. The Verilator run of
  ``make coverage`` stops on the same assertion at seed 3.
- ``top-top_reset_stream``. An append header is presented in the first cycle
  after a reset in mid-traffic, together with a register read. The case
  expects the packet to be accepted (APPEND_COUNT 1, one header seen) and the
  token's 24 sector lines to be written with only the token's bytes changed.
  It fails until the append unit, the translator's append lookups and the
  testbench's stream commands (STREAM_PAUSE, BEAT, RESET_LAUNCH, STREAM_IDLE,
  HEADERS) are all in the release, because ``s_axis_tready`` is held low
  without them. With all three together it passed on seeds 1 and 2.
