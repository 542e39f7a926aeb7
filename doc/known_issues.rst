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
- Timing rests on the synthesis tool's layout estimate (``make synth``, 2,372
  ps for the small build). Its static report before placement still shows
  negative slack on high-fanout nets that are buffered only at placement, so
  the clock is not signed off until ``make pnr`` runs.
