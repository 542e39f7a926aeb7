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

- The top-level append tests derived from the Murphi models
  (top_append_race, top_fork_append, top_dropped_packet) and top_fence_park
  are not written yet. The append unit is built and has its own bench.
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
  same property runs as a bound checker in every simulation. The reorder
  buffer and AR issue take their read IDs and buffer beats as parameters, so
  the proofs can run them at small sizes. The threshold unit still takes its
  sizes from the package.

3. Weaknesses
-------------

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
- KEY_DATA_BEATS and VALUE_BEATS count one event per cycle, so in the large
  build they can read low when two clusters receive beats in the same cycle.
- A writeback that rounds half up instead of to nearest even passes the
  1-ulp output check, because exact ties are rare in the cases.
- A fault in the second level of the lane array's lower-bound reduction was
  not caught by the lane array bench.
- The cover point for a submission ring wrap (``c_sq_wrap``) is not reached
  by any top-level case. The command processor bench covers ring wrap.
- ``bsk_tile_ring.sv``, ``bsk_run_engine.sv`` and ``bsk_bt_xlate.sv`` are
  just over the 600-line split rule.
- The drain figures of ``make reconfig`` count from the last transfer in
  the regions an operation affects, as the testbench sees them. Where a job
  keeps reading the same pages after an invalidate has flipped the epoch, as
  in top_inv_all_traffic, reads that the invalidate does not wait for count
  too, so the figure can read low. The block's DRAIN_CYCLES counter is not
  compared with the bus. ``make reconfig`` runs the small build only.
- Timing rests on the synthesis tool's layout estimate (``make synth``, 2,372
  ps for the small build). Its static report before placement still shows
  negative slack on high-fanout nets that are buffered only at placement, so
  the clock is not signed off until ``make pnr`` runs.
