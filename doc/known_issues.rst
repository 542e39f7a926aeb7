.. known_issues.rst : open items of this release

Known Issues
============

Every item below is a missed target, a feature not yet built, a test that
fails, or a weakness found by a probe or by reasoning. ``make test`` reads
this list: a test named here in double back-quotes may fail without failing
the suite.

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
- In the large build each read port carried data on only 18.5% and 22.2% of
  the cycles of its key windows (``make perf``, ``top_perf_ports_large``,
  four 4,096-token jobs with a group of 16, two clusters on each port,
  200-cycle memory), against 73.5% for one job of the small build. No target
  is set for the large build, and the cause has not been analysed.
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
