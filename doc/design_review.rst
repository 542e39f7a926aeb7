..
   ============================================================================
   design_review.rst : Bisoke-ATTN design review findings
   ============================================================================

############################
Bisoke-ATTN Design Review
############################

.. sectnum::
   :suffix: .

===========
Findings
===========

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show, each with its failing case. These are findings
DR-1 to DR-11. The revised plan was reviewed again in the same way, which gave
findings SR-1 to SR-6. The fetch window revised after the first bandwidth
measurement was reviewed once more, which gave findings WR-1 to WR-5. Its
third round, with tile-held translations, issue by stream and late-plane
lookahead, was reviewed against the whole plan, which gave findings DR-23 to
DR-27. Every fix below is part of the interface specification and the
microarchitecture, except where the fix column says that it was not built.

The findings are listed in the following table. A test or run marked planned
is not yet in the suite or has not yet been run. The two Murphi models of
append, translation and invalidate ordering were run with ``make model`` and
pass, the message model over 3,876,628 states and the pipeline model over
21,350 states. Each counterexample they found is a directed top-level test.

====== ============================================== ================ ============================================== ========================================
ID     Failing case                                   Severity         Fix, or reason for none                        Covered by
====== ============================================== ================ ============================================== ========================================
DR-1   Token 4's append packet misses in the          Data corruption  A packet is registered in the cycle its header make model (run, passes). Append unit
       translator, so it is not yet in the in-flight                   is accepted, before translation, and every key bench (make unit-kv_append, passes): a
       table when a 5-token job's plane-0 run for                      and value run is checked against the table.    header is registered, untranslated, at
       sector 1 passes the check and reads old                         The descriptor's append_fence holds a job      the edge that takes it, and every write
       planes. Later planes are held and read new                      until that many headers have been accepted.    in flight is covered by its translated
       ones, so the key mixes old and new planes.                      The check was later moved after translation by entry. top_append_race and
                                                                       SR-2.                                          top_append_fence (make test, pass).

DR-2   kv_base = 0x8000_0FC0 is 64-byte aligned, so   Data corruption  kv_base must be 4 KiB aligned, otherwise       top_4k_boundary (make test, passes) and
       the plane-0 burst of page 0 at H = 128 crosses or false         DESC_ERROR. Value runs, query reads and output the 4 KiB assertions of the testbench
       0x8000_1000. Query reads and output writes at  READ_ERROR       writes are split at 4 KiB.                     AXI memories
       64-byte offsets cross the same way.

DR-3   Offset at its maximum, 4,096 tokens, one token Accuracy target  A weight floor that dropped zero weights was   top_dr3_float64 (make test, passes)
       at the maximum with V = 2047 and 4,095 at a    missed           adopted first. It is superseded by SR-1, which
       base-2 exponent of -17 with V = -2048. Every                    makes weights a mantissa and exponent and
       small weight rounds to zero, and the block                      drops no pair for a small weight.
       gives 2,047 against about 1,923 in float64,
       124 against a BF16 ulp of 8.

DR-4   4,096-token job, group 8, H = 128, 200-cycle   Target missed    Values are sector-major, up to 16 tiles are    make perf (run): first build 73.5% and
       memory, sector survival by plane 100, 100, 99,                  open, lookahead is on by default, and the      84.2%, revised window 77.2% with the
       77, 40, 21, 15, 11, 9, 8, 8 and 8%. Late key                    scheduler prefers the longest ready run of the grouped decode profile and 87.6% with
       runs average 1.3 beats, plane-major values                      oldest tile when read IDs are scarce. The 64   the scattered-survivor profile, both
       cost 12 single-beat reads per isolated                          outstanding reads are kept.                    missed and listed in the known issues.
       survivor, and with 8 open tiles a cycle model                                                                  Profiles were fixed in the test plan
       gave 48% to 68% port use.                                                                                      before the first run

DR-5   The same job has 196 surviving sectors in 160  Performance      Value staging is allocated per sector and      planned: make perf, value stall counter
       runs. Staging holds two runs of about 240                       holds 20 sectors. A weight buffer holds two
       cycles each, so the value path finishes one                     tiles of weights.
       run per 120 cycles, about 19,200 cycles for
       2,352 value beats.

DR-6   Job A misses on entry 5 (ppn 100) and fill F   Data corruption, Fills carry their epoch and a stale fill is    make model (run, passes). top_stale_fill
       is issued in epoch 0. A is aborted and the     tenant breach    not installed. Its waiting lookups are         and top_stale_fill_error (make test,
       host remaps entry 5 to ppn 200, frees page 100                  replayed in the current epoch (SR-4). Aborts,  pass).
       and invalidates, which completes at once. Job                   quiesces and fences remove their job's waiting
       B misses on entry 5 in epoch 1, joins F and                     lookups, so a fill error reaches only jobs
       gets ppn 100. In a variant F returns SLVERR                     still waiting.
       and faults another queue's job.

DR-7   A 4-entry fault ring that the host drains      Hang             Fault ring space is counted. A record that     top_fault_ring_full (make test, passes)
       slowly and a fifth faulting job. If writeback                   finds the ring full is dropped, a sticky
       waits for ring space, every queue's completion                  overflow bit is set and the latest record
       and any settings commit wait forever.                           stays in registers. Nothing waits for fault
                                                                       ring space.

DR-8   Queue 3 is quiesced as its job enters          Requirement      A job that has entered writeback is not        Command processor bench: done within 100
       writeback, and write responses take 600        missed           affected and retires with its own record.      cycles with 600-cycle write and record
       cycles. Output rows and the completion record                   Every retired job gets exactly one record,     latency (make test, passes).
       take two round trips, so the quiesce ends                       also when an abort meets a read error or       top_quiesce_abort (make test, passes).
       about 1,200 cycles after the last read.                         writeback entry. The invalidate bound counts   top_quiesce_writeback (make test,
                                                                       from the last affected read or append write    passes), drain times in make reconfig.
                                                                       response.

DR-9   With the offset at its maximum every pair      Target case      None to the design, because the required 128   make perf (run): 73.4% with the offset
       survives, so a tile needs 2,048 MAC cycles                      MACs set this. The bandwidth target is         at its maximum, reported beside the
       against 1,536 port cycles, and port use is at                   measured with the adaptive threshold pruning,  pruning figures
       most 75%.                                                       and the offset-maximum figure is reported
                                                                       beside it.

DR-10  A 31-bit subtract (about 1.1 ns) feeds a       Timing           The exp2 path has six stages: subtract and     make synth (run on the whole small
       multiply wider than 16 bits (over 1.5 ns) in                    clamp, scale multiply in two halves, the sum   build): the synthesis layout estimate
       one exp2 stage, and an interpolation multiply,                  of the halves, table lookup, interpolation     meets 2.604 ns. Not signed off, because
       add and shift (about 2.8 ns) share another.                     multiply, and add and shift. The scale         make pnr has not been run
                                                                       multiply takes one stage more than first
                                                                       planned.

DR-11  The pair at the maximum has weight 1.0 =       Data corruption  Weights saturate at 0xFFFF and the rescale is  top_scores_equal and top_max_in_tile0
       0x10000, and every tile that does not raise                     skipped when the maximum is unchanged.         (make test, pass)
       the maximum has a rescale factor of 1.0. A
       16-bit fraction wraps to zero and clears the
       accumulators, or if saturated erodes them by
       0.78% over 512 tiles.

SR-1   131,072 tokens with the offset at its maximum. Accuracy target  Weights are a 16-bit mantissa and a 6-bit      top_long_context_weights (make test,
       Token 0 has p = 1 and every other token p =    missed,          exponent, shifted into 58-bit accumulators     passes)
       1.4/65536, which rounds to 1/65536, so the     soundness        with 12 fraction bits. No pair is dropped for
       denominator is 3.0 instead of 3.8 and token    violated         a small weight, and weight_underflow only
       0's share is 0.33 instead of 0.26. With p =                     reports survivors whose denominator term is
       0.49/65536 all other tokens are dropped                         zero.
       although they lie above the maximum minus the
       offset. The model copied the rounding, so
       model comparisons passed.

SR-2   Sequence B is forked from A, so entry 1 of     Data corruption  Runs are compared by physical sector after     make model (run, passes). Fetch
       both tables holds ppn 7. An append of token 70                  translation, in the cycle AR issue takes them. scheduler bench: packets registered
       through A's table is registered under A's                       Every run is held while a registered packet is after a run's translation hold it until
       entry address, and B's job reads the same                       untranslated, and a held run releases its      issue (make unit-fetch_sched, passes).
       sector through B's table. The entry addresses                   translation and repeats the lookup.            Append unit bench (make unit-kv_append,
       differ, the read is issued and B scores a key                                                                  passes). top_fork_append (make test,
       of mixed planes. A table copied by the host                                                                    passes).
       fails the same way.

SR-3   Queue 2's job has just entered writeback and   Data corruption  QSTATUS.busy stays set until the record's      Command processor bench: busy held until
       the write port is backpressured. The host                       write response, and a queue-idle interrupt     the record lands (make test, passes).
       quiesces queue 2, sees done with no record,                     reports it clearing. Rings and output buffers  top_quiesce_writeback (make test,
       and reuses the output buffer or the completion                  may be reused only when busy is clear.         passes).
       ring. The old job then writes its rows and
       record into memory the host has given up.

SR-4   A lookup in epoch 0 misses and waits for its   Hang             A stale fill replays its waiting lookups as    make model (run, passes).
       fill. An invalidate marks the fill stale,                       new lookups in the current epoch and moves     top_epoch_replay, top_fill_epoch_count,
       flips to epoch 1 and waits for count 0. The                     their counts there. Each fill is counted in    top_xlate_pipe_sweeps and
       stale fill is discarded and serves no lookup,                   its own epoch until it returns.                top_xlate_pipe_steps (make test, pass).
       so the lookup waits forever, count 0 stays at
       1 and the invalidate and the job hang.

SR-5   Small build. Queue 0's head job waits for      Hang             A job waiting for its fence is parked in its   Command processor bench: parked job with
       append packet 10, which the output of queue                     own queue and holds neither the arbiter nor a  commit, abort and quiesce (make test,
       1's job produces. If the arbiter picks queue 0                  cluster. Quiesce and abort remove it, and it   passes). Append unit bench (make
       and holds its job until the header arrives,                     does not count as in flight for a settings     unit-kv_append, passes): APPEND_COUNT
       queue 1 is never served and every queue hangs.                  commit.                                        equals the headers taken after every
                                                                                                                      phase, dropped packets included.
                                                                                                                      top_fence_park and top_quiesce_parked
                                                                                                                      (make test, pass).

SR-6   An append header for a page whose entry is     Hang             A dropped packet's entry clears as soon as the make model (run, passes). Append unit
       invalid is accepted and registered.                             writes it already issued have responded, at    bench (make unit-kv_append, passes),
       Translation faults and the packet is dropped                    once when it issued none.                      phases malformed packets, dropped during
       with no writes, so its entry, which cleared                                                                    lookup and translation faults: every
       only after 24 write responses, never clears. A                                                                 dropped packet's entry clears and the
       later job reading that sector is held forever,                                                                 table drains. top_dropped_packet (make
       and every such fault loses a table entry until                                                                 test, passes).
       the stream stalls for good.

WR-1   gqa profile with 512 slots and issue by plane: Target missed    Oldest tile first stays the main order. The    make sched-model (run): cap 67.1% and
       plane 0 to 2 runs go first, 16 reads of 16                      schedule model weighed a cap of about 190      71.8%, late runs 78.3% and 89.9%,
       beats fill the reorder buffer with 16 to 40                     reorder beats for long key and value runs and  against 79.5% and 89.3% without them.
       IDs busy, then about 900 short reads remain at                  late runs of every open tile in age order.
       under 0.37 beats a cycle, about 77%.                            Both lost in the model, so neither is built.

WR-2   After the last long key run only short runs    Target missed    Once every tile of the job is open, a          make perf (run): 77.2% gqa and 87.6%
       and value reads remain, about four round trips                  lookahead run may have a lookahead run of its  scattered, both missed and listed in the
       with lookahead 1. IDs allow about 520 beats in                  own. A slot gate keeps at most two beats of    known issues. make sched-model (run)
       960 cycles, so gqa is capped near 88% at any                    one slot in the lanes. Discarded beats are     reports the idle cycles by cause and the
       slot count.                                                     counted in DISCARD_BEATS.                      ratio without discarded beats.

WR-3   Death planes depend on the issue order,        Method           The schedule model runs the bit-exact pruning  make sched-model (run): 73.1% and 82.0%
       because tiles are pruned against other tiles'                   with the threshold as it stands when each beat against the first build's 73.5% and
       partial bounds until older tiles retire.                        is scored, and reports fetched and discarded   84.2% with the same rules.
       Replaying fixed death planes undercounts slots                  beats per job.
       and beats.

WR-4   16 open tiles are 64 pages, plus value pages,  Performance,     For the scheduler, none yet. XLATE_LOOKUPS and make sched-model (run, small build):
       and in the large build four clusters share the large build      XLATE_MISSES count the translation cache's     translation waits cost about 250 idle
       64-entry translation cache. Lookups thrash and                  lookups and misses.                            cycles of the gqa key phase. Planned:
       every miss is a 220-cycle fill on the critical                                                                 hit rate in the perf runs of both
       run.                                                                                                           builds.

WR-5   With lookahead a slot freed by death or        Correctness      A run that has a lookahead child neither       Fetch scheduler bench with lookahead and
       retirement can still receive a beat for its                     releases its dead sectors nor settles its      slot reuse checks every key beat's slots
       old sector after reallocation.                                  tile, so slots are freed only when the last    against its sector's owner (make
                                                                       run of a chain completes and no beat of the    unit-fetch_sched, passes). No directed
                                                                       chain is in flight. Plane 0 takes no score or  case was added, because no beat can
                                                                       live bit from the scoreboard.                  reach a freed slot.

DR-23  From plane 6 a sector requests planes 6 to 8   Data corruption  A lookahead run covers exactly the sectors of  Fetch scheduler bench, depth-2 lookahead
       while its neighbour still has planes 7 and 8                    its parent run and is made only after the      round with scarce read IDs (make
       unissued. With read IDs scarce the longest                      parent has been issued, so every sector in a   unit-fetch_sched, passes). The
       ready run, plane 7 of two sectors, goes first,                  ready run has its previous plane issued. Each  plane-order assertion of the lane array
       and the lanes add plane 7 with its margin                       key stream releases beats in issue order, and  checker in every unit and top-level run
       before plane 6, so a pair that holds the job                    lookups of a stream complete in order. The     (make test, passes). Soundness lemmas of
       maximum is pruned. A fill replay behind a                       lane array checker asserts that a beat's plane make formal rerun on this release; the
       younger lookup reorders planes the same way.                    is its slot's next plane.                      lane bound tasks as listed in the formal
                                                                                                                      README.

DR-24  A sector requests planes 6, 7 and 8 with read  Data corruption  None needed in the RTL. The accumulate and     Lane array bench case with up to 12
       IDs free. A fixed-latency memory returns them                   compare stages already forward every write of  beats of one slot back to back, three or
       on consecutive cycles, and planes 7 and 8 both                  the same slot from stages 4 to 8, score and    more on consecutive cycles (make
       read the score before plane 6 has written it.                   live bits, which is every write that a stage 1 unit-lane_array, passes; three
                                                                       read can miss, whatever the lookahead depth.   forwarding faults planted in copies are
                                                                                                                      caught). top_fixed_latency (make test,
                                                                                                                      passes).

DR-25  Sectors X and X+1 request planes 6 and 7 as    Hang             Each beat counts toward the run it was issued  Fetch scheduler bench round with sectors
       two-beat runs. X+1 dies at plane 6 and its                      in, by the run's tag. A beat of a sector that  that die under lookahead, and the
       slot is freed, so its plane-7 beat is stale.                    died under a lookahead run is not scored but   checker's assertion that the run table
       If stale beats complete no run, the plane-7                     completes its run. Slots and runs are released is empty at every job end (make
       run never completes and the tile never                          only when the last run of a chain completes,   unit-fetch_sched, make test, pass).
       retires.                                                        so no beat reaches a reused slot and slots     top_merged_death, seeds 1 to 3 (make
                                                                       carry no generation. Reads of a dead sector    test, passes).
                                                                       that have not reached AR issue are not
                                                                       dropped.

DR-26  Tiles 0 to 12 of a job span all four cache     Hang or loss     The cache is 16 slots of four entries in fixed Translator bench cases for the append
       lines. An append packet for another sequence                    shares: 14 for the cluster and 2 for the       share and token order (make
       misses, runs are held for it, and no line can                   append path in the small build, 3 for each     unit-bt_xlate, passes). top_append_long
       be freed. In the large build four jobs need                     cluster and 4 for the append path in the large and top_append_long_large (make test,
       eight lines.                                                    build. A fill writes only into its requester's pass). XLATE_MISSES of top_perf_long
                                                                       share. A job's next line is filled ahead when  (make perf) against the 128 lines the
                                                                       its head enters the second quarter of a line   job spans, given in the README.
                                                                       in the small build and the last quarter in
                                                                       the large build. The fetch scheduler keeps
                                                                       each open tile's page translations, tagged
                                                                       with the epoch, and looks up again after a
                                                                       flip.

DR-27  The model window of about 7,000 cycles at      Method           The schedule model counts its window's beats   make sched-model (run): beat classes and
       79.5% carried about 5,560 beats, about 1,100                    by class and computes the limits from those    the bound. make perf (run): both ratios,
       more than the budget. A read holds its ID for                   counts. The ratio counts every data beat, the  the discarded fraction and the idle
       about 200 cycles plus its length, and dense                     ratio without discarded beats is given beside  slots by cause, for seeds 1 to 3.
       and value reads need 50,000 to 67,000                           it, and discarded beats stay under 5% of the
       ID-cycles, so no limit was shown to bind.                       key beats. The discard budget holds the        make perf also reports the long job's
                                                                       4,096-token jobs to 3.7%, but the              discarded key beats, 12.6%, a miss listed
                                                                       131,072-token job discards 12.6%.              in the known issues.
====== ============================================== ================ ============================================== ========================================
