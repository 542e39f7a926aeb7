.. known_issues.rst : open items of this release

Known Issues
============

Every item below is a missed target, a feature not yet built, a test that
fails, or a weakness found by a probe or by reasoning. ``make test`` reads
this list: a test named here in double back-quotes may fail without failing
the suite. No test is listed that way at present.

1. Features Not Built
---------------------

The following parts of the specification are not in this release.

- The KV append unit. ``s_axis_tready`` is held low, APPEND_COUNT stays 0, the
  in-flight table is empty, and a job with append_fence above 0 stays parked.
  The directed tests derived from the Murphi models (top_append_race,
  top_fork_append, top_dropped_packet) and top_fence_park wait for it.
- The invalidate command. INV_CMD writes reach only the register. The
  translator's epoch counting and stale-fill replay exist but are driven by no
  command, so top_stale_fill, top_epoch_replay, top_fill_epoch_count and
  top_xlate_pipe_sweeps are not built.
- Cluster fencing is exercised only by the command processor bench, and no
  top-level vector exists for the large build. The large build passes lint
  and elaboration only.
- ``make pnr``, the equivalence check of a routed netlist, and the gate-level
  run of the synthesized netlist have not been run.

2. Missed Targets
-----------------

- Read port data ratio in the key phase, target at least 90% (``make perf``,
  4,096 tokens, group 8, H = 128, 200-cycle memory). Two attempts were made.
  The first gave 71.9% with the grouped decode profile and 76.9% with the
  scattered-survivor profile. The second reserved scoreboard slots per page
  and widened the ready-run pool, and gave 73.5% and 84.2%, the best figures.
  The offset-maximum figure is 72.8%. The bus and the block's KEY_CYCLES and
  KEY_BEATS counters agree exactly. With pruning, key runs from plane 6 on
  average about 1.2 beats, so the 64 read IDs, each held for a 200-cycle
  round trip, cannot keep the port busy, and the twelve-plane chain of the
  last tiles leaves the port idle about half of the last 2,000 cycles. The
  ``make perf`` cases of the two profiles fail on this miss.

- Pruning soundness proof (``make formal``, tasks ``lanes``, ``lanes_narrow``
  and ``threshold``): undecided, so failed. The lane array task found no
  counterexample in steps 0 to 10 and did not finish step 11, the first prune
  decision, in 55 minutes. The threshold task was clean to step 7. The loader
  part passes to depth 20, and the fetch-completeness proof passes to depth 14
  in both port configurations. ``make formal`` is therefore not in CI. The
  same property runs as a bound checker in every simulation. The proofs also
  need size parameters that the reorder buffer, AR issue and threshold unit
  take from the package today, so that wrap and progress can be reached.

3. Weaknesses
-------------

- The translator caches the invalid entries of a filled line. A later lookup
  of such an entry faults without reading the table again. The specification
  says invalid entries are never cached. This matters once the host can
  rewrite tables and invalidate them.
- The append hazard comparison and the read issue are separated by three
  register stages in the scheduler, where the specification asks for one
  step. This matters once the append unit exists.
- A pending invalidate is started by the command processor at once instead of
  when the running one completes, and its range registers are live. This
  matters once the invalidate command exists.
- KEY_DATA_BEATS and VALUE_BEATS count one event per cycle, so in the large
  build they can read low when two clusters receive beats in the same cycle.
- A writeback that rounds half up instead of to nearest even passes the
  1-ulp output check, because exact ties are rare in the cases.
- A fault in the second level of the lane array's lower-bound reduction was
  not caught by the lane array bench.
- The cover point for a submission ring wrap (``c_sq_wrap``) is not reached
  by any top-level case. The command processor bench covers ring wrap.
- ``rtl/fetch/bsk_fetch_sched.sv`` is about 900 lines, past the 600-line split
  rule, and ``bsk_tile_ring.sv``, ``bsk_run_engine.sv`` and
  ``bsk_bt_xlate.sv`` are just over it.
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
