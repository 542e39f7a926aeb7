..
   ============================================================================
   test_plan.rst : top-level verification plan and error bound
   ============================================================================

###############################
Bisoke-ATTN Top-Level Test Plan
###############################

.. sectnum::
   :suffix: .

Verification approach
=====================

The block is checked at its ports against one transaction-level reference
model written from the Bisoke-ATTN Interface Specification. The model
(``dv/model/bsk_model.py``) computes the bit-exact integer pipeline, dense
attention in float64 and an error bound for every output element. The
generator (``dv/model/gen_cases.py``) turns each named case into a directory
of vector files under ``dv/tests/cases``. The testbench (``dv/tb/tb_top.sv``)
loads a case into its memory model, plays the host script through the
AXI4-Lite port and compares what the block wrote with what the model expects.
The vector files are written when a case runs and whenever the model
changes, and are not kept in the repository. Each of them names its
generator in its banner. Cases added after the first list live in case
modules beside the generator (``dv/model/cases_*.py``) and take their seed
from their name, so a new case never changes another case's vectors.

The model never sees timing. The survivor set, the per-tile maxima and the
per-job counters that the specification fixes are independent of when a
threshold reaches the lanes, so they are compared exactly. Values that depend
on timing (key_beats with lookahead on, pruned scores, the order of records
across queues) are left out of the comparison, and the case says so by its
byte masks.

Testbench
=========

Structure
---------

The testbench instantiates ``bsk_attn_top`` with the parameter ``BUILD`` and
surrounds it with behavioral models of its own. The following table lists
them.

=====================  ======================================================
Module                 Function
=====================  ======================================================
``tb_top``             clock, reset, script interpreter, final comparison,
                       bandwidth measurement, read beats and key windows per
                       port, fence drain timing, cycle watchdog
``tb_pkg``             sparse 64-byte line memory shared by the AXI models,
                       error regions, random numbers, expected survivors
``tb_axi_rd_mem``      AXI4 read slave, one per read port
``tb_axi_wr_mem``      AXI4 write slave
``tb_axil_host``       AXI4-Lite host with ``write`` and ``read`` tasks
``tb_axis_src``        AXI4-Stream source for append packets, which can keep
                       its beats through a reset and present the first one in
                       the first cycle after it
``bsk_surv_mon``       bound into every ``bsk_cluster``, checks survivors and
                       scores at the scoreboard-to-softmax interface
=====================  ======================================================

Memory models
-------------

The read model accepts an address with a random ARREADY (probability set by
the backpressure percentage), checks ARSIZE = 6, ARBURST = INCR, ARLEN at
most 15, 64-byte alignment, ARCACHE = 0011, ARPROT = 000, that no burst
crosses 4 KiB and that the ID has no burst still open on the port. A burst
becomes eligible after the configured latency. In the large build each of
the two read ports has its own model, with its own latency and backpressure
if the case sets them. Error regions are given by address and apply to
whichever port reads the beat. Each
cycle one eligible burst is picked at random among those that are the oldest
open burst of their ID, so bursts of different IDs complete out of order and
their beats interleave. With ``CFG inorder 1`` (or ``+inorder=1``) the oldest
eligible burst is picked instead, so at a fixed latency the bursts return
whole and in issue order. RVALID is withheld at random with the backpressure
percentage, and the beat is held until RREADY. RRESP is taken from the error
regions by beat address. Lines never written read as ``BAADF00D`` repeated.

The write model accepts AW and W with random ready, takes data in AW order,
checks AWSIZE, AWBURST, the 4 KiB rule, WLAST, known data in every strobed
byte and, for a start address inside a line (a 32-byte record), that no
strobe lies below it. It writes the strobed bytes. A beat whose strobed bytes
touch an error region is not written, and its burst answers with that
region's response. B responses are
returned after the write latency, in order per ID and in random order across
IDs.

Either model can hold transfers in a region. A read burst accepted while it
touches a hold region takes its data and responses at acceptance and returns
nothing until the hold is released or its own delay has passed, so a stale
block-table fill carries the table as it was when the fill was issued. A write
burst in a hold region gets its response only then.

Both models clear every transaction in flight while rst_n is low, so the
memory system is reset with the block as the specification requires. The
memory contents are kept.

Host script
-----------

Each case holds ``regs.txt``, which the testbench executes line by line. The
following table lists the commands. Addresses, data, masks and strobes are
hexadecimal, counts and responses decimal.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Action
   * - ``CFG latency N``, ``CFG wlatency N``, ``CFG bp N``, ``CFG timeout N``,
       ``CFG rdlimit N``
     - read latency, write response latency, backpressure percentage,
       watchdog cycles, largest number of read IDs that may be open from now
       on (0 for no check)
   * - ``CFG latency_p0 N``, ``CFG latency_p1 N``, ``CFG bp_p0 N``,
       ``CFG bp_p1 N``
     - read latency and backpressure of one port, in place of the common
       setting
   * - ``CFG wstall N``
     - with N = 1 AWREADY and WREADY stay low until ``CFG wstall 0``, while
       B responses are still returned
   * - ``W addr data``
     - register write, response must be OKAY
   * - ``WS addr data strb resp``
     - register write with strobes and an expected response
   * - ``R addr value mask resp``
     - register read, ``data & mask`` and the response must match
   * - ``POLL addr mask value cycles``
     - read until ``data & mask == value``, error after the cycle limit
   * - ``WAITIRQ cycles``
     - wait for ``irq`` high
   * - ``IRQ level``
     - ``irq`` must be at the level three cycles later
   * - ``WAIT low high``
     - idle cycles, random in the range (``high`` optional)
   * - ``DRAIN limit``
     - the cycles from the last read beat to the host seeing the done bit of
       the preceding ``POLL`` must not exceed the limit (plus 40 cycles of
       poll granularity)
   * - ``RESET cycles``
     - rst_n low, then the next command starts in the first cycle after reset
   * - ``ERR_RD addr bytes resp``, ``ERR_WR addr bytes resp``
     - error response for any beat touching the region
   * - ``ERR_CLEAR``
     - remove every error region
   * - ``KV_REGION base page pages``
     - page pool of one job, its key and value halves, for the beat counts
       and key windows below (the first one starts the count)
   * - ``BUS_COUNTERS``
     - KEY_CYCLES_Pp and KEY_BEATS_Pp of each port, KEY_DATA_BEATS and
       VALUE_BEATS must equal the figures counted on the bus
   * - ``RD_WINDOW addr bytes``
     - count read beats of bursts whose beat address lies in the window
   * - ``WAIT_RD beats cycles``
     - wait until the window has counted the beats, error after the limit
   * - ``RD_CHECK beats``
     - the window must have counted exactly this many beats
   * - ``WAIT_AW addr bytes cycles``
     - wait for a write address in the window, error after the limit
   * - ``WATCH port addr bytes``
     - add a window of the job to be fenced, on the port of its cluster
   * - ``ARM_IRQ``
     - record the first cycle in which ``irq`` is high from now on
   * - ``FENCE_DRAIN limit compare``
     - no watched read may be open or return at or after the recorded
       interrupt, and the cycles from the last watched read beat to it must
       not exceed the limit plus one; with ``compare`` 1 DRAIN_CYCLES must
       also be within two cycles of them
   * - ``REC_CLUSTERS mask count addr...``
     - the cluster fields of the records at the addresses must name exactly
       the clusters of the mask
   * - ``PERF_KEYS base page key pages``
     - key-half address ranges for the bandwidth measurement
   * - ``PERF_REPORT target``
     - print and check the key-phase ratio against the target percentage
   * - ``BEAT data last``
     - queue one stream beat (512-bit data, byte 63 first)
   * - ``STREAM_IDLE cycles``
     - every queued beat must be accepted within the limit
   * - ``STREAM_PAUSE flag``
     - queue beats without presenting them
   * - ``HEADERS count``
     - append headers accepted since reset, counted on the bus
   * - ``RESET_LAUNCH cycles``
     - reset that keeps the queued beats and presents the first one in the
       first cycle after it
   * - ``HOLD_RD addr bytes cycles``, ``HOLD_WR addr bytes cycles``
     - hold read bursts or write responses in the region for the given
       cycles, or until released when 0
   * - ``RELEASE_RD``, ``RELEASE_WR``
     - release every hold and remove the hold regions
   * - ``UNHOLD_RD``
     - remove the read hold regions, while bursts already held keep their
       hold
   * - ``FORBID_RD addr bytes``, ``FORBID_WR addr bytes``, ``ALLOW``
     - any read or write address touching the region is an error, until
       ``ALLOW``
   * - ``HAZARD addr...``
     - sectors that no read may touch from the next header accepted to the
       write response that covers each of them
   * - ``HAZARD_DONE``
     - every such sector must have seen its header and write response
   * - ``APPEND_GUARD flag``
     - with flag 1, each accepted header whose block-table entry in memory
       translates guards the packet's 12 key and 12 value sectors. No read
       burst over them may raise ARVALID from the header's cycle until every
       write of the packet has responded
   * - ``APPEND_GUARD_DONE count``
     - exactly this many headers were guarded, none failed to translate, and
       the writes of every one have responded
   * - ``LATENCY_RANGE low high``
     - read latency drawn from the range for every burst, ended by a high of
       0 and ignored under ``+latency``
   * - ``INV_STORM cmd period cycles``
     - write INV_CMD with ``cmd`` every ``period`` cycles for the given
       cycles, and clear invalidate_done whenever ``irq`` is high
   * - ``INV_WAIT cycles``
     - read INV_CMD until busy and pending are clear, error after the limit.
       Before each read, invalidate_done is cleared while ``irq`` is high.
       ``RDRAIN`` takes its done cycle as after ``POLL``
   * - ``STALE addr bytes``
     - with only invalidate_done enabled, any read touching the region is an
       error once ``irq`` has risen twice after this command
   * - ``STALE_REPORT``
     - print how many ``STALE`` regions have been closed
   * - ``PROGRESS addr bytes window least addr bytes``
     - from the first read beat in the first region, every whole window of
       the given cycles must carry at least ``least`` beats in it, until a
       write address in the second region or ``PROGRESS_END``
   * - ``PROGRESS_END``
     - stop the progress count, error when no whole window was judged
   * - ``WAIT_KEYS beats cycles``
     - wait for key beats in the ``KV_REGION`` pools, error after the limit
   * - ``WAIT_AR addr bytes cycles``, ``WAIT_AW addr bytes cycles``
     - wait for a read or write address touching the region
   * - ``TRACK addr bytes``, ``UNTRACK``
     - regions whose reads and writes the next operation affects
   * - ``MARK``
     - the request cycle of the next operation
   * - ``RDRAIN kind limit``
     - the cycles from the later of the request and the last tracked read
       beat or write response to the host seeing done in the preceding
       ``POLL``, printed as ``RECONFIG kind N``, must not exceed the limit
       (plus 40 cycles of poll granularity)
   * - ``MEMW addr data``
     - the host rewrites 32 bits of memory, such as a block-table entry
   * - ``DUMP addr bytes``
     - write the bytes to the file named by ``+dump``
   * - ``SHOW addr name``
     - read a register, which must answer OKAY, and print it as
       ``SHOW name value``
   * - ``W_AFTER beats delay limit addr data window bytes...``
     - count the read beats whose address lies in one of the windows, and
       present the register write so that it is accepted ``delay`` cycles
       after the edge that takes the counted beat numbered ``beats`` (0 is
       that same edge); the cycle of acceptance is printed, error if the
       beats do not arrive within the limit
   * - ``MEM addr data mask``
     - compare one memory line now, in the format of ``expect_mem.txt``
   * - ``BYTE_IN addr value...``, ``REG_IN addr mask value...``
     - the memory byte, or the register read under the mask, must equal one
       of the values
   * - ``IF_BYTE addr value command``, ``IF_REG addr mask value command``
     - run the command only when the memory byte, or the register read
       under the mask, equals the value
   * - ``REC_FIND base entries low high data mask``
     - among the 32-byte records at base + 32n for n below entries, low to
       high must equal the 256-bit data under the mask
   * - ``TALLY name``
     - add one to the script's count of that name, which starts at 0. Run
       under ``IF_REG``, it records the outcome of a race for later checks
   * - ``IF_TALLY name value command``
     - run the command only when the count equals the value
   * - ``R_TALLY addr name base``
     - register read, which must answer OKAY with the base (decimal) plus
       the count
   * - ``D command``
     - a disturbance, skipped in a ``+calm`` run
   * - ``CHECK``
     - compare memory, outputs and survivors
   * - ``END``
     - report and finish

The plusargs ``+latency=N`` and ``+bp=P`` override the case's settings, and
``+seed=N`` sets the seed of every random choice in the testbench. Without
``+seed`` the seed is drawn from the simulator's own seed, so the run is
repeatable for a given simulator seed.

Vector files
------------

Each case directory holds the files in the following table.

=====================  ======================================================
File                   Content
=====================  ======================================================
``mem.hex``            ``@<line address> <line>``, the line as a 512-bit
                       number with byte 63 first
``regs.txt``           host script
``expect_mem.txt``     ``@<line address> <line> <byte mask>``: completion
                       and fault records, and untouched output buffers
``expect_out.txt``     per output element: byte address, model BF16, float64
                       reference, bound
``expect_surv.txt``    per job reaching a cluster: tiles with M(t), G and
                       their valid bits, then every survivor with its score
``summary.txt``        model statistics (survivors, value beats, pruned mass)
=====================  ======================================================

Checks
------

The final comparison applies the following rules.

* Completion and fault records are compared byte for byte under the mask,
  with the field values of the specification (cluster 0xFF for a job that
  used none, tag 0 for DESC_READ, the failing beat, entry or line address,
  lpage and entry where the specification defines them). For READ_ERROR,
  FAULT and ABORTED the four counters are masked. key_beats is compared only
  in cases that run with the offset at its maximum and lookahead off. The
  lpage of a FILL_READ record is masked, because any page of the failing line
  may meet the error first.
* Every output element must equal the model's BF16 value exactly, because
  the datasheet specifies the correctly rounded quotient. The report also
  counts elements 1 ulp away, which the requirements' 1-ulp target would
  allow. Every element must lie within the bound of the float64 value derived
  in section "Error bound against float64". A line of the expected file that
  cannot be read fails the case.
* Output buffers of jobs that end in DESC_ERROR are filled with ``5A`` and
  must be unchanged.
* The survivor monitor compares every REC_TILE_START (tile number, M(t),
  m_valid, G before the tile, g_old_valid), every kept lane of a REC_SLOT
  (the pair must be a survivor of the model and its score must be exact) and
  every REC_TILE_END (survivor count of the tile, job_last). A lane that the
  model keeps but the block drops is an error. Slots without survivors may
  appear and are not compared. A job is matched to the expected list by its
  first REC_TILE_START, so queues may be served in any order.
* Every job that completes normally must have been seen by the monitor to
  its last tile. A job stopped by an error or an abort may end anywhere, and
  a quiesced job may start again from tile 0, also after its last tile,
  because a quiesce can stop it before writeback takes its rows. A stopped job may withdraw a
  record it offered, but a record must not change while it is offered. A
  case with expected survivors fails if no monitor is bound.
* The testbench asserts that every valid and ready output and ``irq`` are low
  at every clock edge at which rst_n is low (the first edge of the run
  excepted), that AR, AW and W hold their payload until accepted, and that
  RREADY is high out of reset.
* A cycle watchdog ends every case with an error after the case's timeout.
* Every read beat must belong to an open burst of its ID on its port.
* In the large build the monitor of every cluster checks the jobs it runs.
  A job that a fence stopped is taken over by the monitor of the cluster
  where it starts again, and it must then be seen to its last tile.
* An append case checks the 24 sectors of every packet that was written as
  whole lines, so the token's bytes hold the new rows and every other byte is
  unchanged. The bytes of a token whose packet was dropped after some writes
  may have issued are masked. A case whose stream is never accepted fails at
  ``STREAM_IDLE``.

Tests
=====

Functional cases
----------------

The following table lists the top-level cases of the small build. All of them
run in ``make test`` with the seeds given in ``dv/tests/tests.txt``.

============================  ===============================================
Case                          What it shows
============================  ===============================================
top_registers                 offsets, reset values, fields and record codes
                              taken from ``sw/bsk_regs.h``, which the
                              generator first compares with the tables of the
                              datasheet and refuses on any difference. Every
                              offset of the global space and of the eight
                              queue blocks at its reset value or with SLVERR,
                              BUILD fields, strobed writes, read-only
                              writes ignored, unused RW bits read as 0, shadow
                              and active settings, commit interrupt under
                              IRQ_ENABLE, the registers of the features not
                              built in this release, the whole sweep again in
                              the first cycle after a reset
top_main_offset_max           one queue, H = 128, group 8, 700 tokens,
                              offset at its maximum and lookahead off, so
                              every counter including key_beats is exact;
                              completion interrupt and its clearing
top_adaptive                  adaptive threshold at offsets of 6 and 12 bits
                              of weight, 1,000 tokens
top_head_dims                 H = 64 and 128 in one queue
top_group_sizes               group sizes 1 to 8 with causal positions
top_contexts                  contexts of 1, 2, 63, 64, 65, 255, 257 and
                              1,300 tokens with exact key_beats
top_multi_queue               queues 0, 3 and 7 with weights 1, 2 and 3, all
                              enabled at once
top_back_to_back              six jobs in an 8-entry ring, two doorbells
top_scores_equal              every key identical, offset 0
top_zero_query                all-zero query, every weight equal
top_min_times_min             -2048 times -2048 in every element, also one
                              such token among far lower scores
top_partial_page              contexts ending inside a page and a sector,
                              with the largest keys past the context end
top_prefill_causal            first rows of a sequence, a causal chunk in the
                              middle and one at token 0
top_slverr_last_round         SLVERR on key plane 11, then a good job
top_query_read_error          DECERR on a query row
top_value_read_error          DECERR on a value plane of a surviving sector
top_entry_invalid             invalid block-table entry, fault record and
                              FAULT_LAST
top_tenant_mismatch           tenant check
top_pool_bound                ppn at or above the committed pool limit
top_fill_read_error           SLVERR on a block-table fill
top_desc_checks               each descriptor check alone (13 descriptors,
                              bt_length below the page count among them),
                              then a good job
top_desc_read_error           descriptor read error stops the queue with
                              SQ_HEAD kept
top_output_write_error        SLVERR on one output line, WRITE_ERROR with the
                              other rows written
top_record_write_error        completion record write error stops the queue,
                              restart by enable 0 then 1
top_cq_full                   4-entry completion ring held full by the host
top_fault_ring_full           six faulting jobs into a 4-entry fault ring
                              while another queue completes four jobs
top_4k_boundary               query and output rows straddling 4 KiB,
                              misaligned kv_base giving DESC_ERROR
top_dr3_float64               one token at the maximum with V = 2047, 4,095
                              at (S - M) s = -17 with V = -2048
top_weight_underflow          700 tokens at (S - M) s = -30, every weight
                              below 2^-28, weight_underflow and PERF[7]
top_long_context_weights      3,000 tokens, one maximum, the rest at a
                              relative weight of 1.4/65536
top_max_in_tile0              16 tiles with the maximum in tile 0
top_reset_mid_traffic         reset at a random point of a two-job run, a
                              register read in the first cycle after reset,
                              a one-cycle reset with a write in the first
                              cycle after it, a doorbell in the first cycle
                              after a reset (ignored, since the ring size is
                              0 again), the run repeated
top_backpressure              40% backpressure on every port and a read
                              error in the middle of the run
top_random_mix                twelve jobs of random shape, positions, offset
                              and scale over three weighted queues, also at
                              50% backpressure and a 300-cycle latency
top_scale_extremes            ls_mant 0 (equal weights), ls_mant 65,535 with
                              ls_shift 0 (clamped exponents), ls_shift 63
top_offset_zero               offset 0 with the maximum rising in every tile,
                              and the same keys in falling order
top_extremes                  queries, keys and values at the ends of the
                              INT12 range
top_quiesce_abort             quiesce of a 3,000-token job at a random point,
                              SQ_HEAD back on it, resume and completion, then
                              an abort with its ABORTED record; the done bit
                              within 1,000 cycles of the last read beat
top_settings_commit           commit requested while a job runs: the job keeps
                              its tenant check and faults, the next job runs
                              with the check off and at most 4 read IDs open
top_rounding_ties             equal weights, so each output is the mean of
                              its row's visible values, chosen so that all
                              2,560 outputs are exact BF16 ties: odd and even
                              mantissas, ties that carry into the exponent
                              and ties at 2,036 and 2,044 next to the largest
                              output
top_reset_stream              reset in mid-traffic with an append header
                              presented in the first cycle after it, beside a
                              register read. The packet must be accepted and
                              write only its token's bytes (fails until the
                              append unit is built)
top_ring_wrap                 all eight queues with submission rings of 2 to 5
                              and completion rings of 2 to 5 entries, 47 jobs,
                              every ring wrapping while jobs are posted and
                              running. The host keeps SQ_SIZE - 1 descriptors
                              posted and consumes records only when the
                              completion ring is full, so each poll ends on an
                              exact CQ_TAIL. A reused slot runs its
                              descriptor again
top_slots_full                4,133 tokens at the largest offset with
                              lookahead on and a 200-cycle latency, so that
                              1,034 sectors ask for the 256 slots, then 20
                              tiles at H = 64 whose only sector past plane 1
                              is the top one in tile 0, to take all 16 open
                              tiles while tile 0 waits. The scoreboard
                              checker's whole_pool cover shows the slots run
                              out. The open-tile count is not seen at the
                              ports
top_late_runs                 three jobs of 5 to 8 tiles whose sectors stay
                              live to the late planes in most or all tiles
                              (12 and 14 bits of offset, the scattered
                              profile), 200-cycle latency
top_lookahead_reuse           three jobs of 2,300 to 3,000 tokens with one
                              top token, in which every other sector dies at
                              plane 1, 2 or 3, so slots are freed and taken
                              again with lookahead beats in flight; 200-cycle
                              latency and 40% backpressure
top_die_plane1                a query of ones, one key at 2047 in token 0 and
                              every other key in [0, 1024) with an offset of
                              16, so every sector but the top one is fetched
                              at planes 0 and 1 only (H = 64 and 128)
top_one_tile                  jobs of exactly 256 and of 257 tokens at
                              H = 64 and 128
top_append_long               an 8,192-token job at 10 bits of offset whose
                              table spans eight cache lines, while 40 packets
                              for another sequence arrive throughout and
                              fenced jobs on a second queue read that
                              sequence as it grows; 200-cycle latency. Also
                              run on the large build
top_merged_death              12 tiles, query of ones, offset 16: in every
                              page two adjacent sectors outlive the rest, one
                              holds the top key and survives and the other
                              dies at plane 5, 6 or 7, so a merged run of the
                              two carries a lookahead beat of a dead sector;
                              seeds 1 to 3
top_slverr_deep               SLVERR on plane 11 of a surviving sector in the
                              last tile of a 6-tile job whose other sectors
                              die at planes 1, 2, 8, 9 or 10, then a good
                              job; KEY_READ fault with address and lpage
top_reuse_deep                three jobs (20 tiles, 2,500 tokens at H = 64,
                              1,800 tokens) whose sectors die at planes 7 to
                              10, so slots are freed with late lookahead
                              planes in flight and reused by younger tiles
                              and the next job; 20% backpressure
top_fixed_latency             the memory's latency fixed at 200 (24 with
                              seed 3) and no backpressure, a few sectors of
                              the last two tiles live to plane 11 while the
                              rest die at plane 1, so lookahead planes of one
                              slot return on consecutive cycles
============================  ===============================================

``top_slverr_deep``, ``top_reuse_deep`` and ``top_fixed_latency`` lean on
lookahead past one plane, which the scheduler gives only once every tile of
the job is open, so before the lookahead depth by plane is built they test
that tail alone.

Unit bench stimulus
-------------------

Most unit stimulus is random. The following table lists the directed
stimulus that targets fault classes which random values rarely expose.

===================  ==========================================================
Bench                Directed stimulus
===================  ==========================================================
``unit-writeback``   every third round, accumulators on exact ties of acc /
                     den (even, odd and carrying mantissas) over denominators
                     of 1, powers of two, equal-weight sums and odd values,
                     and the largest accumulators over den = 1. Each class
                     must occur, and every result must equal the exact
                     round to nearest even in all 16 bits. At the end, every
                     record write fails for 400 cycles while the fault port
                     is stalled, so that at least 8 failed records wait for
                     their fault records, which must then all arrive in
                     response order. Every write ID must have been issued
``unit-lane_array``  CASE_TREE_MAX gives every slot of a row its two largest
                     lower bounds one apart, on each pair of token positions,
                     so each level of the maximum tree decides alone, with
                     invisible tokens holding the highest key.
                     CASE_TREE_SUM puts the extreme weights of both signs in
                     blocks of 1 to 64 elements, so one level of the adder
                     tree sees its largest sums and the next cancels them.
                     CASE_BACK_TO_BACK requests every plane of one or two
                     sectors at once without gaps, so a slot's beats follow
                     each other as fast as the lanes take them, on
                     consecutive cycles at H = 128 and group 8. The bench
                     fails unless three beats of one sector were taken back
                     to back, and at group 8 on consecutive cycles
===================  ==========================================================

Large build
-----------

A case whose name ends in ``_large`` runs on the large build (four clusters,
two read ports, group 16). Every case of the table above also runs once on
the large build under that name. Its vectors are written by the same
function, with every job of a full group of 8 widened to 16 rows (extra
query rows drawn alike, or rotated copies of given rows) and the BUILD word,
the fence registers, the group limit of the descriptor check and the group
sizes of ``top_group_sizes`` taken from the large build. In cases with more
than one queue the cluster field of the records is not compared, because
which free cluster a queue gets is free. With a single queue every job runs
on cluster 0.

The following table lists the cases written for the large build.

============================  ===============================================
Case                          What it shows
============================  ===============================================
top_four_clusters_large       four queues start at once with H = 128 and 64,
                              contexts of 700 to 2,100 tokens, offsets of 6,
                              10 and 14 bits and the maximum, groups of 16
                              and 11 and a causal chunk; the four records
                              name all four clusters
top_two_ports_large           eight jobs over four queues with a 40-cycle,
                              25% backpressure port 0 and a 260-cycle, 40%
                              backpressure port 1
top_cluster_read_error_large  SLVERR on a plane-0 key sector of one job while
                              three others run with exact key_beats
top_commit_busy_large         commit requested while every cluster is busy:
                              SET_COMMIT stays pending, the running jobs
                              keep their tenant check (one faults), a job
                              rung meanwhile starts only after the commit
                              and runs with the check off and at most 6
                              read IDs open
top_bus_counters, _large      KEY_CYCLES_Pp and KEY_BEATS_Pp of each port,
                              KEY_DATA_BEATS and VALUE_BEATS against the
                              bus, two clusters on each port in the large
                              build
top_fence_restart_large       fence of cluster 0 at a random point of a
                              job, also at 30% backpressure and a 150-cycle
                              latency: no read of the stopped job returns
                              after FENCE_STATUS, fence_done within 1,000
                              cycles of its last read beat on port 0, the
                              job runs again on cluster 1 with output and
                              record (exact key_beats) as undisturbed;
                              cluster 0 returned to service takes the next
                              job
top_fence_all_busy_large      fence of cluster 0 with all four busy: its job
                              waits in its ring, all four records name
                              clusters 1 to 3
top_fence_writeback_large     fence as the job's first output write address
                              appears, with a 600-cycle write latency: the
                              job retires on cluster 0 and the next job runs
                              on cluster 1
top_fence_quiesce_large       fence and quiesce of the same queue: the job
                              returns to its ring, no read of it while the
                              quiesce holds, then it runs on cluster 1;
                              DRAIN_CYCLES against the bus
top_fence_three_large         clusters 0 to 2 fenced under load: all eight
                              jobs finish on cluster 3; with all four fenced
                              a rung job reads nothing until the fence is
                              cleared, then runs on cluster 0
top_fence_commit_large        a 3,000-token job with one entry of another
                              tenant runs with the tenant check off until all
                              four clusters are fenced; the check is
                              committed on while the job waits in its ring,
                              so its second dispatch gives a TENANT fault on
                              that entry, then a good job runs
============================  ===============================================

Append, invalidate and quiesce cases
------------------------------------

The cases in the following table come from the case module
``dv/model/cases_reconfig.py``. The append part of the model
(``dv/model/bsk_append.py``) packs the packets, applies the translation checks
of the datasheet and gives the bytes each packet writes. The first cases of
the append and invalidate groups follow the counterexamples of the Murphi
models (``make model``). A sequence whose memory changes keeps its old image
in ``mem.hex``, and the model computes every job that runs after the change
from the new one.

==========================  =========================================================
Case                        Sequence and check
==========================  =========================================================
top_append_fence            A job fenced on one packet parks with fence_wait set,
                            then reads the appended token. A second packet at
                            H = 64 and a job fenced on two follow.
top_append_race             Token 4's packet is streamed with a cold table, its
                            fill held 300 cycles and its writes 600 cycles, then a
                            fenced 5-token decode job. No read of the token's 24
                            sectors between the header and their write responses,
                            and the job matches the model with the new token.
top_fork_append             Tables A and B map logical page 1 to ppn 7. A job on B
                            reads page 1 (token 70 not visible to it) while token
                            70 is streamed through A with its fill and writes held.
                            No key or value read of the pool for 300 cycles while
                            the packet is untranslated, no read of its sectors
                            until their write responses, and a fenced job on B then
                            sees the new token.
top_dropped_packet          A packet through an invalid entry gives APPEND_XLATE
                            and writes nothing. A job fenced on it reads the old
                            token through another table. The entry is repaired and
                            invalidated, the packet resent and read by a second
                            fenced job. Nine faulting packets, one more than the
                            in-flight table holds, are followed by a good one.
top_fence_park              Queue 0's head job is parked on a packet that is
                            streamed only after queue 1's two jobs have completed.
top_append_malformed        Packets with tlast on beat 5 of 9 and on the header
                            alone, without tlast on their last beat, and with a bad
                            head_dim, kv_base, bt_base or token, each with its
                            APPEND_FORMAT record, then two good packets. A job
                            reads the sector of a dropped token.
top_append_write_error      SLVERR on the plane-3 key sector write: one
                            APPEND_WRITE record with its address, the other 23
                            sectors written, and a later job reads the sector.
top_append_full_table       Ten packets with every append write response held:
                            exactly eight headers are accepted until the hold ends.
top_append_reset            Reset three beats into a packet, then a packet whose
                            header is offered in the first cycle after reset, then
                            a reset with a packet's writes outstanding and one more
                            packet.
top_append_decode           Three sequences grow by one token a packet while
                            decode jobs on three queues, each fenced on every packet
                            so far, read them up to their newest token. Also at 30%
                            backpressure and a 150-cycle memory.
top_append_order            Two packets for one token and one for its neighbour in
                            the same sector, the first writes' responses held 400
                            cycles. The later packet's bytes remain, and a job
                            fenced on all three reads them.
top_append_xlate_faults     Packets past bt_length, through a tenant mismatch and
                            past a pool limit of 2,048 give APPEND_XLATE with the
                            entry address and value (0 past bt_length). With the
                            tenant check off the mismatched packet is written.
top_append_held_run         A job's runs are held behind a packet whose write
                            responses are held. The job is aborted, then a second
                            job is quiesced the same way. Both complete within the
                            drain target while the writes are still held, and the
                            quiesced job runs again to the model.
top_stale_fill              Job A's fill of entry 5 (ppn 100) is held 3,000 cycles.
                            A is aborted, entry 5 is moved to ppn 200 and
                            invalidated, and job B of another queue is submitted.
                            B never reads ppn 100 and matches the model.
top_stale_fill_error        The same with SLVERR on the held fill only. B is not
                            faulted and no fault record is written.
top_epoch_replay            Two jobs and a packet miss on one table line while its
                            fills are held. A range invalidate runs and an all
                            invalidate is pending until the fills are released.
top_fill_epoch_count        A held fill of an aborted job keeps two invalidates of
                            its entry busy for 2,000 cycles. After they complete,
                            the next job reads only the new page.
top_xlate_pipe_sweeps       Eight jobs, each with a random read latency, while
                            entry 2 moves between two pages of equal content and
                            is invalidated at a random point of the job. No read
                            of the old page after done.
top_xlate_pipe_steps        Entry 2 is moved and every entry invalidated 0 to 6
                            cycles after the first read of its page, one job per
                            step. No read of the old page after done.
top_inv_other_queues        Queue 2's table is rewritten and invalidated while
                            queues 0 and 1 run. Queue 2's next job reads only the
                            new page. Queues 0 and 1 are compared with a calm run.
top_inv_append_outstanding  An all invalidate waits for the append writes issued
                            before it, which are held 1,500 cycles.
top_inv_back_to_back        A running and a pending invalidate. A new range and a
                            third start written meanwhile neither change the
                            pending range nor start anything.
top_inv_all_traffic         Three all invalidates at random points of a 3,072-token
                            job with a 200-cycle memory.
top_inv_after_reset         An all invalidate written in the first cycle after
                            reset, then a job.
top_inv_range_lines         A range of entries 14 to 17 across two table lines. The
                            moved entry 17 is dropped, and the next job reads only
                            its new page.
top_inv_range_random        Six times a random entry of a 20-entry table moves
                            between two pages of equal content, and a random range
                            of up to 35 entries around it is invalidated. The next
                            job reads no old page.
top_inv_cmd_fields          A start with the start byte unstrobed starts nothing.
                            Both start bits start one invalidate, a range start
                            makes one pending and a further start is ignored.
                            invalidate_done raises irq under IRQ_ENABLE.
top_inv_then_append         A cached entry is moved and invalidated, then a packet
                            through it writes the new page, and neither reads nor
                            writes reach the old one.
top_inv_slow_refill         A 192-token decode job at H = 64 with read latency of 1
                            to 4 cycles. Its first table fill is held while every
                            entry is invalidated and returns 30 cycles after the
                            command, and the refill of the replayed lookup is
                            answered 1,500 cycles after its address. The
                            invalidate must complete within the drain target of
                            the held fill's return, which the refill of the new
                            epoch does not extend, and the job matches the model.
                            Also run on the large build.
top_inv_held_start          The same hold under a range invalidate A of the job's
                            six entries with an all invalidate B pending. A
                            completes within the drain target while the refill is
                            still out and B waits for it. INV_CMD then reads busy
                            alone, and a range start C of a moved entry is taken
                            as pending. B and C complete and INV_CMD clears, no
                            read reaches the moved page's old copy once C has
                            completed, the job reads the new copy and matches the
                            model. Also run on the large build.
top_quiesce_final_plane     A quiesce while the final key plane is held in flight,
                            the job run again to the model, then an abort with
                            SLVERR on a final-plane read that returns in the drain.
top_quiesce_writeback       A quiesce after the first output write with a
                            600-cycle write latency and the rows' responses held.
                            Done within 1,500 cycles, busy until the record's
                            response, no write to the rows or the record slot for
                            3,000 cycles after busy clears, then the rings are
                            used again.
top_quiesce_many_reads      An abort and then a quiesce of 2,560-token jobs with a
                            200-cycle memory, every read returning in the drain
                            answered with SLVERR. The quiesced job runs again to
                            the model.
top_stop_before_dispatch    Abort, then quiesce, of a job whose descriptor read is
                            held 600 cycles (ABORTED with cluster 0xFF, SQ_HEAD
                            kept), and abort of a job that waits for the cluster
                            behind another queue's job.
top_quiesce_parked          Quiesce and abort of a job parked on its fence while
                            queue 6 runs, compared with a calm run.
top_abort_other_queues      Abort of a long job of queue 0 while queue 1 waits and
                            runs, compared with a calm run.
top_reconfig_random         Two sequences grow by one packet at a time while fenced
                            decode jobs on two queues read them, with invalidates of
                            every entry and quiesces of either queue at random
                            points. Also at 30% backpressure and a 150-cycle memory.
==========================  =========================================================

Quiesce with a held record write
--------------------------------

The cases in the following table come from ``dv/model/cases_verif.py`` and
are written from section "Quiesce and Abort" of the datasheet alone. In each
of them the quiesce finds the queue's job past the point where a quiesce could
stop it, with only its completion record left to write and the write channel
stalled by ``CFG wstall``. The done bit is then required at once, which the
cases take as the host seeing it within 60 cycles of the QCTRL write (the
``RDRAIN`` limit of 20 cycles plus its 40 cycles of poll delay). While the
channel stays stalled for 3,000 more cycles, busy must stay set, CQ_TAIL at 0
and the queue's completion cause clear. After the stall, the record must land
once with the job's own status, no further write may reach the ring or the
rows for 3,000 cycles, and a second job must complete into the next ring entry.

================================  =====================================================
Case                              Sequence and check
================================  =====================================================
top_quiesce_record_wait           Every output write response of the queue's only
                                  job has returned, and its record waits at AWREADY
                                  low. Also run on the large build.
top_quiesce_error_record_wait     The only job is stopped by SLVERR on a plane-0 key
                                  sector, and its READ_ERROR record and KEY_READ fault
                                  record both wait at AWREADY low. The job retires
                                  with READ_ERROR and SQ_HEAD advances. Also run on
                                  the large build.
top_quiesce_records_queued_large  Two queues of the large build have finished
                                  writeback, and both records wait, one behind the
                                  other. Both queues are quiesced, and both done bits
                                  are required at once.
================================  =====================================================

Queue control and counter rules
-------------------------------

A reading of sections "Bus Rules", "Queue Registers", "Quiesce and Abort",
"Fault Ring" and "Performance Counters" of the datasheet against the cases
above found the rules in the following table exercised by no case. Each now
has a case in ``dv/model/cases_verif.py``.

=======================  ============================================  =====================================
Case                     Rule                                          Sequence and check
=======================  ============================================  =====================================
top_quiesce_abort_both   When quiesce and abort are both set, the      QCTRL is written 0x7 while the job's
                         abort applies, and both done bits are set     last key plane is held 400 cycles.
                         when it ends.                                 Both done bits and both causes are
                                                                       set, the record is ABORTED, SQ_HEAD
                                                                       advances, and the queue runs again.
top_queue_idle_cause     queue_idle is set when busy clears and the    Not set while the next descriptor
                         queue cannot start another job by itself.     runs with its reads held. Set when
                                                                       the ring empties and when enable is
                                                                       cleared during a job, which still
                                                                       completes while the next descriptor
                                                                       is not fetched. irq follows it under
                                                                       IRQ_ENABLE.
top_stop_idle_queue      A request finds no job, so done is set at     Quiesce, then abort, of an enabled
                         once. A request is a level that blocks        empty queue: done within 60 cycles
                         descriptors. Enable going from 0 to 1 clears  and no record. A doorbell during the
                         QSTATUS bits 4:2.                             abort request fetches nothing for
                                                                       2,000 cycles. Enable 0 then 1 clears
                                                                       both done bits and the job runs.
top_stopped_queue_stays  A queue stopped by an error takes no          SLVERR on the first record write.
                         descriptor until enable is cleared and set    stopped, ERROR bit q and record_error
                         again, and clearing ERROR does not restart    are set, CQ_TAIL stays 0. Clearing
                         it. A failed record does not advance CQ_TAIL  ERROR, or writing enable as 1 again,
                         and sets no completion cause.                 leaves SQ_HEAD at 1 for 2,000 cycles.
                                                                       Enable 0 then 1 clears stopped, and
                                                                       the next record lands in entry 0.
top_queue_reg_writes     Ring base and size registers are taken only   Sizes and bases are taken while
                         while the queue is disabled and not busy. A   disabled and idle, and a size write
                         size above 65,536, or an index at or above    zeroes SQ_TAIL or CQ_HEAD. Sizes of
                         the ring size, is ignored. Base bits below    65,537 and indices equal to the size
                         the alignment read back as written.           are ignored. Base and size writes
                                                                       while enabled, and while busy with
                                                                       enable cleared, are ignored. Jobs
                                                                       use the aligned bases, and no read
                                                                       reaches the base written late.
top_jobs_counter         JOBS counts completion records of any status  PERF_CTRL clears JOBS. An OK, a
                         at their write response, and PERF_CTRL        DESC_ERROR and a READ_ERROR record
                         clears every counter at once.                 give 3. A fourth record held at
                                                                       AWREADY low for 1,000 cycles is not
                                                                       counted until it lands. A second
                                                                       clear reads 0.
top_fault_write_error    A failed fault record write stops the queue   SLVERR on fault entry 0 for the
                         it names and advances nothing. Its            KEY_READ record of a job: stopped,
                         RECORD_WRITE record is held in FAULT_LAST     ERROR bit q, record_error and fault
                         only, and the next fault record is written    are set, FAULT_TAIL stays 0 and
                         to the same entry.                            FAULT_LAST holds RECORD_WRITE with
                                                                       the tag, queue and entry address.
                                                                       After a restart, the next job's
                                                                       KEY_READ record lands in entry 0.
top_fault_ring_regs      With FAULT_SIZE 0 no record is written and    A KEY_READ fault with FAULT_SIZE 0
                         no overflow is reported. A FAULT_SIZE above   writes nothing and sets no overflow.
                         65,536 or a FAULT_HEAD at or above the size   FAULT_SIZE 65,537 and FAULT_HEAD 4
                         is ignored, a size write zeroes head and      are ignored, FAULT_SIZE 4 zeroes
                         tail, and the low 5 base bits are ignored.    head and tail. With FAULT_HEAD 2
                                                                       one record lands at the aligned
                                                                       base and the next overflows, with
                                                                       FAULT_STATUS, fault_overflow and
                                                                       FAULT_LAST set and entry 1 intact.
top_queue_strobes        A register write changes only strobed bytes,  A quiesce written to QCTRL with
                         and an unstrobed byte of a write-one-to-      byte 0 unstrobed is not taken.
                         clear field counts as zeros.                  Strobed, done follows. A QSTATUS
                                                                       write of quiesce_done with byte 0
                                                                       unstrobed clears nothing.
=======================  ============================================  =====================================

Races at the ports
------------------

The cases in the following table come from ``dv/model/cases_race.py``. Each
holds a rule of the datasheet against a race that the cases above do not
reach: an append header accepted while a job's run of the same sector is
about to issue, invalidates of every entry started faster than a fill
returns, and quiesce or abort requests that reach a job while its lookahead
runs are being loaded.

The storm case takes its progress threshold from the datasheet alone. A key
run of one H = 64 page plane is eight beats, and a window of 1,000 cycles,
the invalidate's completion bound, holds a 250-cycle fill and the read it
translates twice over. A job that keeps making progress under the storm
therefore returns at least eight beats in every window.

==========================  =========================================================
Case                        Sequence and check
==========================  =========================================================
top_append_guard            Ten 256-token jobs at H = 128 with the offset at its
                            maximum, lookahead and the tenant check on, read latency
                            of 1 to 4 cycles and ARREADY high about half the time.
                            While each job reads, 40 packets that write tokens of its
                            pages with their own rows again are queued back to back
                            and offered with tvalid high 30% of the time.
                            ``APPEND_GUARD`` judges every read burst, and the jobs
                            and memory match the model. Also run on the large build,
                            with six rounds of two jobs on two queues, so that both
                            read ports carry runs.
top_inv_storm               A 2,560-token decode job at H = 64 with a fixed
                            250-cycle memory, six packets past its context through
                            the same table, and INV_CMD = 2 written every 150 cycles
                            for 6,000 cycles. Before each 1,000 cycles the host moves
                            one of the job's pages to an equal copy, and the old copy
                            is closed to reads after two invalidate completions, and
                            in any case once the invalidates have drained. Every
                            1,000-cycle window must carry at least eight read beats
                            of the job, the last invalidate must complete within the
                            drain target, and the job and packets end as the model
                            says. It drives the pipeline model's counterexample of a
                            start that does not wait for the replayed lookups
                            (``make model``).
top_quiesce_rounds          Twelve rounds of quiesce (QCTRL = 3) or abort
                            (QCTRL = 5) after 1 to 150 key beats of a 400-token job
                            with a small offset, then resume. Read latency is drawn
                            from 1 to 300 cycles for every burst, with 20%
                            backpressure and any return order. Every done bit
                            follows the drain target, SQ_HEAD and CQ_TAIL follow
                            each round, an aborted job leaves its output rows as
                            they were, and the records and outputs match the model.
                            Sixteen seeds, and four on the large build.
==========================  =========================================================

Stress crosses
--------------

The cases in the following table come from ``dv/model/cases_stress.py``. They
cross rules that the cases above exercise one at a time: the extremes of the
sizes and the offset, memory timing that changes within a job, read errors in
the middle of a tile, control requests against append packets, and requests
swept cycle by cycle across a boundary. Every case but
``top_stress_max_context`` also runs on the large build under its ``_large``
name, and the two fence cases run on the large build only.

=====================================  =========================================================
Case                                   Sequence and check
=====================================  =========================================================
top_stress_offsets                     Full-scale queries and keys at offsets of 0, 1, 2^29,
                                       2^30 − 1, 2^30, 3 × 2^29, 2^31 − 1, 2^31, 2^31 + 1,
                                       2^32 − 2 and 2^32 − 1. Rows of one sign with one top
                                       and one bottom token, at offsets one below, equal to and
                                       one above their score span near 2^30, so the final
                                       filter drops or keeps the bottom token by one unit.
                                       All-negative scores at offsets above 2^31, where the
                                       threshold lies below −2^32, and equal scores at offsets
                                       0 and 2^32 − 1. JOBS, VALUE_BEATS and UNDERFLOW must
                                       equal the sums over the records.
top_stress_row_mix                     One group with an all-zero row, rows of 2,047 and of
                                       −2,048 in every element, a row with one non-zero
                                       element and rows that end at token 0 and token 255, at
                                       offsets of 0, 1 and 5 and with ls_mant 0.
top_stress_reserved_bits               Descriptors with random values in bits 31:8 of the
                                       tenant word and bits 31:22 of the logit-scale word, under
                                       the tenant check, at logit scales from (0, 5) to (1, 63).
top_stress_sizes                       One token with one row and with a full group at H = 64
                                       and 128, contexts of exactly 64, 256, 512, 768 and
                                       1,024 tokens, rows that see only token 0 and rows on
                                       both sides of a tile boundary, first with exact
                                       key_beats, then again with pruning and lookahead.
                                       After the first pass JOBS, KEY_DATA_BEATS, VALUE_BEATS
                                       and UNDERFLOW must equal the sums over the records.
top_stress_max_context                 One job of 131,072 tokens at H = 64 with rows that end
                                       at token 0, at tile boundaries and at the last token.
top_stress_latency_swing               Jobs of 700 to 2,500 tokens on three queues while the
                                       read latency is redrawn from 1 to 700 cycles and the
                                       backpressure from 0 to 50% every 50 to 600 cycles (each
                                       port on its own in the large build). The key window
                                       and beat counters must equal the bus figures.
top_stress_xlate_thrash                Two jobs on each of four queues over tables of 100 to
                                       160 pages, one a fork that shares 80 pages with another,
                                       so the 64-entry translation cache misses throughout and
                                       several clusters fill the same lines, while latency and
                                       backpressure swing.
top_stress_write_backpressure          Output rows, records and twelve append packets while
                                       AWREADY and WREADY drop for 100 to 900 cycles at a time,
                                       row write responses are held and every channel, the
                                       stream included, has 40% backpressure. A fenced job
                                       reads every appended token.
top_stress_mid_tile_errors             SLVERR on a plane-0 key sector and DECERR on a value
                                       sector of a survivor in tile 1 of a three-tile job,
                                       SLVERR on a descriptor beat of queue 7 while queue 0
                                       runs its middle tile, and DECERR on the block-table line
                                       of tiles 4 to 7 of a ten-tile job, with a 200-cycle
                                       memory and 30% backpressure. Each fault record, the
                                       stopped queue and the next job of each queue are
                                       checked.
top_stress_burst_edge_errors           SLVERR and DECERR on beat 15 and beat 0 of 16-beat key
                                       bursts, on plane 5 of an 8-sector key plane and on the
                                       first and last beat of a value sector, with lookahead
                                       off and nothing pruned. The fault record names the
                                       failing beat, and the next job runs with exact
                                       key_beats.
top_stress_header_race                 Ten jobs, each with a packet whose header is accepted 0
                                       to 9 cycles after the job's first key address. The
                                       token shares a sector with the job's last visible
                                       tokens, so no read of the sector may be issued (its
                                       ARVALID first high) after the header's cycle and
                                       before its write response.
top_stress_header_race_values          The same for value reads. The header is accepted 0 to
                                       15 cycles after the first value read of the job's last
                                       page, whose value sectors are read in quick succession.
top_stress_header_at_clear             A job's runs wait behind a packet whose write responses
                                       are held for 1,500 cycles. A second packet for the same
                                       sector is accepted at 17 points around the first
                                       packet's last response (from 11 cycles before it to 5
                                       cycles after it in the small build with seed 1), so the
                                       entry that holds the runs clears as the next one
                                       registers.
top_stress_header_race_planes          The same with lookahead on, 0 to 9 cycles after the
                                       first read of plane 1, 4 or 8 of the job's last page.
top_stress_fence_met_quiesce           A quiesce written from 3 cycles before to 12 cycles
                                       after the header that meets a parked job's fence. The
                                       job stays in its ring with no record, the done bit comes
                                       within the drain target, and the job runs to the model
                                       once resumed.
top_stress_abort_error_sweep           An abort written 40 to 100 cycles after the address of a
                                       plane-0 key read that returns SLVERR. Exactly one record
                                       (READ_ERROR or ABORTED, the status byte masked), the
                                       abort done, SQ_HEAD advanced and the next job exact.
top_stress_fence_held_run_large        Cluster 0 fenced while its job's runs wait behind a
                                       packet whose write responses are held. The fence
                                       completes without the writes, and the job finishes on
                                       another cluster once they respond.
top_stress_malformed_held              A job's runs wait behind a packet that turns out
                                       malformed: no tlast on its last beat with the rest of
                                       the stream withheld, tlast on beat 4 of 9, and tlast on
                                       the header. Each drop releases the runs, so the job
                                       completes while the stream is still withheld, and the
                                       token's bytes stay unchanged. A good packet and a
                                       fenced job follow.
top_stress_reset_in_flight             A reset while a job's runs wait behind a packet whose
                                       body is withheld, a job is parked on its fence, a commit
                                       is pending and an invalidate has been started. Registers
                                       read their reset values, and a table entry moved during
                                       the reset is never read through its old page.
top_stress_inv_quiesce_remap           With a 150-cycle memory, the host moves entry 2 to a
                                       copy of its page while a job reads the table, starts an
                                       invalidate of the entry and quiesces the queue in the
                                       next write. Both complete within the drain target, and
                                       the job, run again, never reads the old page. An abort
                                       with an invalidate of every entry follows while another
                                       queue's job waits on the same table.
top_stress_fence_values                Jobs fenced on 2^31 and 2^32 − 1 packets stay parked
                                       for 3,000 cycles with no read of their query, then retire
                                       ABORTED with cluster 0xFF. A fence of 0 is met at once,
                                       a fence of 2^32 − 1 with the enable clear is ignored,
                                       and fences of 1 and 2 follow the packets.
top_stress_queue_control               A parked job keeps its place when its queue's enable is
                                       cleared, runs once its packet arrives and sets
                                       queue_idle. DECERR on the first beat, then on both beats,
                                       of a later descriptor stops the queue with SQ_HEAD on it,
                                       and after enable is cleared and set the descriptor runs.
top_stress_quiesce_mid_packet          A quiesce, then an abort, while a packet's header has
                                       been accepted and its body is withheld by the source.
                                       Done within the drain target, SQ_HEAD and CQ_TAIL as
                                       required, the quiesced job run again to the model.
                                       Then a job whose fence is met by a bare header is
                                       dispatched and reads the token once the body arrives.
top_stress_parked_quiesce_wrap         A job parked on its fence is quiesced while queue 1
                                       wraps its three-entry rings. The fence is met under the
                                       quiesce, and neither the job's descriptor nor its query
                                       is read until the request is cleared. A second parked
                                       job is aborted with cluster 0xFF.
top_stress_inv_append_reads            Eight packets fill the in-flight table with their
                                       write responses held while a job reads the same pages.
                                       A range and a pending all invalidate of the table
                                       complete within the drain target, and fenced jobs,
                                       one of them causal, read every new token during a
                                       third invalidate.
top_stress_ring_sizes                  Four queues with rings of 65,536 entries, which read
                                       back as written and take three jobs each, and four with
                                       rings of two entries, which run three rounds of one job,
                                       all eight at once under weights of 0 to 15.
top_stress_settings_steps              Seven jobs back to back, each commit requested while
                                       the previous job runs. Read-ID limits of 64, 1, 0, 100,
                                       3, 7 and 2, burst caps from 0 to 31, lookahead, tenant
                                       check and a pool limit of 2,048 change between jobs.
                                       Every ACT register reads back as written, the testbench
                                       holds the open read IDs to each job's limit, and the
                                       TENANT and POOL_BOUND faults follow the set of each job.
top_stress_commit_parked               A commit requested while the only job is parked on its
                                       fence completes within 500 cycles, and the job then runs
                                       with the tenant check off. A second parked job whose
                                       fence is met while a commit waits for a 3,000-token job
                                       of another queue is dispatched only after the commit,
                                       so it faults under the tenant check the commit turns on.
top_stress_readahead_edges             With bt_length exactly 16 the block-table line of entry
                                       16 is never read. With bt_length 2^32 − 1 that line may
                                       be read ahead after the last tile, and its SLVERR
                                       produces no fault record.
top_stress_address_extremes            Query rows, output rows and block tables whose bytes
                                       carry across bit 32, bit 34 and up to bit 63, page
                                       pools at 0xFFFF_F000_0000_0000 with ppns up to
                                       2^23 − 1, and a DECERR whose 64-bit address goes into
                                       the KEY_READ record.
top_stress_writeback_sweep             An abort or a quiesce written 0 to 45 cycles after a
                                       job's first output write address. The job keeps its OK
                                       record and outputs, the done bit comes within 200
                                       cycles and SQ_HEAD advances.
top_stress_doorbell_sweep              A quiesce written 0 to 256 cycles after the doorbell.
                                       No record and no output write while the job is out,
                                       SQ_HEAD stays on it, and it runs to the model when the
                                       queue is resumed.
top_stress_fence_dispatch_sweep_large  Cluster 0 fenced 0 to 256 cycles after the doorbell of a
                                       job that finds every cluster free. The job ends with its
                                       own result on some cluster.
=====================================  =========================================================

The random cases in the following table run with more seeds than their first
rows. The seed changes the random choices of the testbench (ready and valid
stretches, the order of returns across IDs, random waits), not the vectors.

==========================  ==================  =====================================
Case                        Added seeds         Plusargs
==========================  ==================  =====================================
top_random_mix              5, 6, 7 and 8       8 with ``+bp=60 +latency=500``
top_reconfig_random         7, 8 and 9          9 with ``+bp=40 +latency=250``
top_backpressure            4 and 5
top_quiesce_abort           5 and 6
top_append_decode           5 and 6             6 with ``+bp=50 +latency=300``
top_xlate_pipe_sweeps       4 and 5
top_inv_range_random        4 and 5
top_ring_wrap               4 and 5             5 with ``+bp=50 +latency=300``
top_reset_mid_traffic       5 and 6
top_fence_restart_large     3                   ``+bp=40 +latency=300``
==========================  ==================  =====================================

Stop races
----------

The cases in the following table come from ``dv/model/cases_stop.py``. Each
sweeps a stop request cycle by cycle across a race, with ``W_AFTER`` timing
the register write from a read beat on the bus. Every step of a sweep runs a
copy of one job (100 tokens, H = 64, a full group, an offset of half a bit of
weight), so that only the request moves. Where the datasheet allows two
outcomes the case accepts either and compares everything else exactly: one
completion record for the job, with the model's counters and rows when it is
OK and the output buffer untouched otherwise, the done bit within 1,000 cycles
of the last read beat, and a job on the same queue and cluster after each
step that must match the model. Every case but the fence case also runs on
the large build under its ``_large`` name, where the cases of read errors and
faults run each step on cluster 0 and then on cluster 1 (port 1) with
cluster 0 fenced.

====================================  =========================================================
Case                                  Sequence and check
====================================  =========================================================
top_stop_writeback_abort              An abort accepted 16 to 48 cycles after the job's last
                                      value beat, across the cycle where writeback takes the
                                      first accumulator beat. The job retires ABORTED or OK.
top_stop_writeback_quiesce            The same with a quiesce. SQ_HEAD and CQ_TAIL agree on
                                      whether the job retired or returned to its ring, and
                                      after the resume its one record and rows match the
                                      model.
top_stop_writeback_fence_large        The job's cluster fenced 16 to 48 cycles after its last
                                      value beat. FENCE_STATUS within 1,000 cycles of the
                                      job's last read on its port, a settings commit then
                                      completes, the record names cluster 0 or 1, and
                                      cluster 0 takes the next job.
top_stop_key_error_abort              The first beat of the first plane-0 key read returns
                                      SLVERR and an abort is accepted 0 to 8 cycles later.
                                      The KEY_READ record is in the ring and in FAULT_LAST,
                                      and the job retires READ_ERROR or ABORTED.
top_stop_key_error_quiesce            The same with a quiesce. The job retires READ_ERROR, or
                                      returns to its ring and, with the error removed, runs
                                      to the model after the resume. SQ_HEAD before the
                                      resume tells which, and the record must match it.
top_stop_value_error_abort            As top_stop_key_error_abort on plane 0 of the value
                                      sector of the first survivor (VALUE_READ).
top_stop_query_error_abort            As top_stop_key_error_abort on the first query beat
                                      (QUERY_READ).
top_stop_entry_invalid_abort          The block-table fill brings an invalid entry for page 0
                                      and an abort is accepted 0 to 8 cycles after its beat.
                                      The ENTRY_INVALID record is written, and the job retires
                                      FAULT or ABORTED.
top_stop_entry_invalid_quiesce        The same with a quiesce. The job retires FAULT, or
                                      returns to its ring. The entry stays invalid, so after
                                      the resume the job faults again, with a second
                                      ENTRY_INVALID record, and retires FAULT. SQ_HEAD before
                                      the resume tells which, and the job's records in the
                                      ring (one or two) and FAULT_TAIL must match it.
top_stop_key_error_pair               Both plane-0 key reads fail on their first beat. The
                                      earlier-issued one, on the other key read ID, is held
                                      until 20, 150 or 500 cycles after the later one has
                                      returned. The record of the error that returned first
                                      must be in the ring, the other may be, and the job
                                      retires READ_ERROR.
====================================  =========================================================

An error beat that returns no later than the edge at which the stop's register
write is accepted has returned before the job was stopped, because a request
takes effect only after its write is accepted. Its fault record is therefore
required at every step of these sweeps.

Reconfiguration runs
--------------------

``make reconfig`` runs the lines of ``dv/tests/tests.txt`` with outcome
``reconfig``. Every quiesce, abort and invalidate of these cases is followed
by ``RDRAIN``, which measures the cycles from the later of the request and the
last transfer in the regions the operation affects (the job's pages, query
rows and table, or the packet's page) to the host seeing done. Because the
host polls, the figure includes up to about 30 cycles of poll delay. Where
unaffected traffic continues in the tracked regions, as in top_inv_all_traffic,
the figure can read low. A case with disturbance lines runs a second time with
``+calm``, which leaves them out, and both runs dump the output rows and
completion records of the other queues. Those jobs run with lookahead off and
the offset at its maximum, so their records, key_beats included, are defined
exactly. The report ``dv/bin/reconfig_report.py`` prints the worst figure of
each operation against the target of 1,000 cycles and fails on a larger
figure, a failed run or a dump that differs from its calm run.

Bandwidth runs
--------------

The bandwidth target is measured by ``make perf`` on 4,096-token jobs with
H = 128, a group of 8, decode positions, lookahead and the tenant check on, a
burst cap of 16 and a read limit of 64. The memory answers after 200 cycles
with ARREADY always high and its beats back to back. These cases set the
read model to return the bursts in issue order (``CFG inorder 1``), and a
line with ``+inorder=0`` runs the same draws with the bursts of different IDs
returned in random order and interleaved, as in every other case. The testbench watches read port 0. The key phase runs from the first
key AR accepted to the last key beat returned, and the ratio is the number of
read beats accepted in that window divided by its length in cycles. The
figure is printed as ``PERF key_phase_cycles=... beats=... ratio=...`` and
compared with KEY_CYCLES_P0 and KEY_BEATS_P0, which may differ from the bus
figures by at most four.

Each seed of a ``perf`` line runs on its own draw of the profile's data. The
generator writes draw N of a case to ``dv/tests/cases/drawN/CASE`` from a
random state seeded by the case's seed and N, and the testbench runs it with
seed N. The profiles are fixed here, before any measurement, and are never
changed on a result. They are given in the following table. For gqa and
scattered the scale s is chosen from each draw's data so that one standard
deviation of the scores is the stated number of bits of weight, and the
offset is the score distance at which the weight falls to the stated power of
two.

==============  ==============================================================
Profile         Data
==============  ==============================================================
gqa             common query direction c, elements N(0, 300); each query
                c + N(0, 150); each key N(0, 400) + a c with a drawn from an
                exponential distribution of mean 0.4; 3 bits per standard
                deviation, offset 2^-10
scattered       queries U[-400, 400), keys U[-600, 600); one sector in 12,
                chosen at random, holds one token whose elements are
                U[1200, 2048) with the sign of the summed query; scale from
                the other tokens at 2.5 bits, offset 2^-12
shift_one       direction d, elements N(0, 150); each query d + N(0, 30);
                keys U[-200, 200); 164 tokens (4%), chosen at random, have
                640 d / \|d\| added; offset 800,000, scale 1000 >> 10
shift_eight     as shift_one, but each query i has its own direction d_i,
                elements N(0, 150), and each shifted token takes
                640 d_i / \|d_i\| for an i drawn at random
offset_max      the gqa data with the offset at its maximum; reported only,
                because the MACs pace this job and cap the port near 75%
==============  ==============================================================

Every element is rounded to the nearest integer and clipped to
[-2048, 2047]. Over draws 1 to 16 the model keeps 3.5% to 4.1% of the pairs
of shift_one and 2.3% to 7.0% of those of shift_eight.

The following table gives the lines of ``make perf`` for the target, each
over seeds 1 to 16. Every draw of these lines is judged against 90%.

=======================  ==============  ========================================
Case                     Read order      Profile
=======================  ==============  ========================================
top_perf_gqa             issue, random   gqa
top_perf_scattered       issue, random   scattered
top_perf_shift_one       issue           shift_one
top_perf_shift_eight     issue           shift_eight
=======================  ==============  ========================================

``top_perf_long`` runs one 131,072-token job of the gqa profile (2,048
pages over a pool of 4,096) at a 200-cycle latency, with the bursts of
different IDs returned in random order, and prints XLATE_LOOKUPS
and XLATE_MISSES with ``SHOW``, from which the translation hit rate is read,
together with the key-phase ratio of port 0. It has no target, and its
outputs, record and survivors are checked as in every other case. Its vectors
take 106 MB, and a run takes about two minutes.

``top_perf_ports_large`` runs four jobs of the gqa profile with a group of
16 on the large build, two clusters on each read port and random return
order, and compares the key
windows and beat counters of both ports with the bus as ``BUS_COUNTERS``
does. It reports the data ratio of each port and has no target.

``make perf`` writes the draws that are missing or older than the model,
runs every seed of every line with outcome ``perf`` through the simulator's
batch mode with ``PERF_JOBS`` runs at a time (4 by default), and then runs
``dv/bin/perf_report.py``. For each run the report prints the ratio, the
ratio without the discarded lookahead beats that the scheduler checker
counts, the discarded beats over the window's beats and the idle slots by
cause from the ``PERF idle port=...`` lines. Beside every run of a judged
line it prints the schedule model's figures for the same draw and memory
seed, in which the bursts of different IDs return in random order. It then
prints, for every line, the minimum, median and maximum ratio over its draws
and the number of draws under 90%. The report fails when a line is missing,
a run has an error other than the target miss, a judged line has fewer than
16 draws or a run of it shows another read order than the line asks for, or
any draw of a judged line is under 90%. Two runs of ``make perf`` with four
jobs, 99 simulations and 64 model runs, took 7 and 15 minutes on a shared
machine and gave the same figures.

All values are U[-2048, 2048). The model reports the following key sector
fetch fractions per plane of draw 1 for an ideal threshold (tiles in order,
every plane judged with that plane's own bounds), and the summary file of
each draw gives its own. They describe the data and are a lower limit for
what the block fetches.

==============  ==============================================================
Profile         Sectors fetched by plane 0 to 11 in draw 1 (%)
==============  ==============================================================
gqa             100 100 59 23 16 13 11 10 9 9 9 9
scattered       100 100 100 100 14 8 8 8 8 8 8 8
shift_one       100 100 100 100 100 100 68 29 19 16 15 15
shift_eight     100 100 100 100 100 100 100 92 69 53 47 44
offset_max      100 for every plane
==============  ==============================================================

Error bound against float64
===========================

Terms
-----

For one query let S_j be the exact scores of its visible tokens, M their
maximum, and s = ls_mant / 2^(ls_shift + 10). The float64 reference uses the
weights w_j = 2^(-(M - S_j) s) and o = sum(w_j v_j) / sum(w_j). The block
differs from it in four ways, which are bounded separately and added.

Pruned mass
-----------

Let K be the survivors whose exponent and whose later rescale exponents all
stayed below the clamp of 65,535, and N every other visible pair. A pair in N
that survived has an exact weight below 2^-64. With mu = sum_N(w) / sum(w)
and o_K the mean over K, ::

    o - o_K = mu (o_N - o_K)
    abs(o - o_K) <= mu R

where R is the range (maximum minus minimum) of element h over the visible
tokens. This is at most the specification's 2 mu V_max.

Weight quantization
-------------------

Every weight reaching the accumulators is a product of exp2 evaluations: the
pair's own weight and one rescale factor for each later tile that raised the
maximum. One evaluation takes an exponent x in units of 2^-10, uses
e = floor(x) and returns m 2^-16 2^-k. For x in [e, e + 1) with g = e mod 1024
the ratio to 2^(-x/1024) lies in [m(g) 2^(g/1024), m(g) 2^((g+1)/1024)) /
65536. The model evaluates this for all 1,024 values of g and obtains the
relative error range ::

    delta_lo = -1.69e-5
    delta_hi =  7.13e-4

Most of delta_hi is the exponent floor, 2^(1/1024) - 1 = 6.77e-4. Table
rounding, interpolation and the saturation of m at 65,535 add the rest. With
n the largest number of evaluations on a pair of K (one plus the query's
rescales), a = (1 + delta_lo)^n - 1 and b = (1 + delta_hi)^n - 1. For weights
w_j (1 + d_j) with d_j in [a, b], ::

    o' - o_K = sum(w d (v - o_K)) / sum(w (1 + d))

Replacing d by d - (a + b)/2 in the numerator leaves it unchanged, because
sum(w (v - o_K)) is zero, and gives ::

    abs(o' - o_K) <= (b - a) R_K / (2 (1 + a))

with R_K the range of element h over K.

Truncation
----------

Each accumulation term is floored once in acc and once in den, and each
rescale floors acc and den once. One unit is 2^-28 of the weight of the pair
at the maximum. Every floor loses at most one unit, and a rescale factor is
below 1, so earlier losses never grow. A pair in N that survived contributes
at most one unit, because its terms floor to 0 or -1. With n_s survivors and
r rescales the losses e_acc and e_den lie in [-E, 0] with E = n_s + r, and ::

    abs(acc / den - o') = abs(e_acc - o' e_den) / den <= E (1 + V_max) / den

where V_max is the largest magnitude of a value over the visible tokens and
den is the final denominator of the model. It is at least 65,535 * 2^12
because the pair at the final maximum is added after the last rescale.

Rounding
--------

The model rounds acc / den exactly to nearest even, half an ulp, and the block
may differ from the model by one ulp. The bound therefore adds 1.5 BF16 ulp,
taken at the magnitude of o plus the terms above, and 1e-9 (1 + V_max) for
the float64 evaluation of the reference.

Bound
-----

The bound checked for element h of a query is ::

    B = mu R + (b - a) R_K / (2 (1 + a)) + E (1 + V_max) / den + 1.5 ulp

The model asserts, for every generated job, that its own BF16 output lies
within B of the float64 value. On the generated cases the model's error uses
at most about half of B.

The bound of the specification (section Error Bound) is looser in every term:
2 mu V_max against mu R, (2^-8 + R 2^-7) V_max against the two middle terms,
and 2 ulp against 1.5 ulp. The specification allows the tighter bound that the
model derives, and the testbench uses it. The model also evaluates the
specification's bound (``spec_bound``) for comparison.

Cover points
============

The following table lists the cover points of the top level and the case that
reaches each of them.

==============================================  =============================
Cover point                                     Case
==============================================  =============================
H = 64 and H = 128                              top_head_dims
every group size 1 to 8                         top_group_sizes
context 1, page and sector boundaries, >1 tile  top_contexts,
                                                top_partial_page
causal rows with dead pairs in a live sector    top_prefill_causal
nothing pruned (offset maximum)                 top_main_offset_max
pruning at plane 3 or earlier                   top_adaptive, top_perf_gqa
rescale on a later tile, no rescale when equal  top_adaptive,
                                                top_max_in_tile0
weight exponent k >= 28                         top_weight_underflow
exponent clamp at 65,535                        top_min_times_min
tile with no finished slot                      top_perf_scattered
each completion status 0 to 4                   top_desc_checks,
                                                top_slverr_last_round,
                                                top_entry_invalid,
                                                top_output_write_error
fault causes 1 to 5, 7 to 9 and 13              error cases above
fault ring overflow                             top_fault_ring_full
completion ring full                            top_cq_full
ring wrap of SQ and CQ (c_sq_wrap, c_cq_wrap)   top_ring_wrap, top_cq_full
several queues eligible at once                 top_multi_queue
burst crossing 4 KiB avoided (rows)             top_4k_boundary
read beats interleaved across IDs               every case
quiesce and abort of a running job              top_quiesce_abort
settings commit while a job runs                top_settings_commit
read-ID limit respected                         top_settings_commit
reset with reads in flight                      top_reset_mid_traffic
register access in the first cycle after reset  top_reset_mid_traffic,
                                                top_registers
doorbell in the first cycle after reset         top_reset_mid_traffic
stream beat in the first cycle after reset      top_reset_stream
exact BF16 ties on the full path                top_rounding_ties
backpressure on every port                      top_backpressure
four clusters busy at once                      top_four_clusters_large
both read ports, own latency and backpressure   top_two_ports_large
cluster fence mid-job, in writeback, with a     top_fence_restart_large,
quiesce, of three and of four clusters          top_fence_writeback_large,
                                                top_fence_quiesce_large,
                                                top_fence_three_large
append at H = 64 and 128, fenced job parked     top_append_fence
append fault causes 10, 11 and 12               top_append_malformed,
                                                top_dropped_packet,
                                                top_append_write_error
in-flight table full                            top_append_full_table
stream beat in the first cycle after reset      top_append_reset
invalidate pending behind a running one         top_epoch_replay,
                                                top_inv_back_to_back
invalidate done before a slow replayed refill   top_inv_slow_refill,
                                                top_inv_held_start
invalidate waiting on fills and append writes   top_fill_epoch_count,
                                                top_inv_append_outstanding
quiesce and abort during the final plane        top_quiesce_final_plane
quiesce of a job in writeback                   top_quiesce_writeback
quiesce while a record write is held            top_quiesce_record_wait,
                                                top_quiesce_error_record_wait,
                                                top_quiesce_records_queued_large
quiesce and abort together                      top_quiesce_abort_both
queue_idle cause, stop of a queue with no job   top_queue_idle_cause,
                                                top_stop_idle_queue
restart of a queue stopped by an error          top_stopped_queue_stays
ring register writes while enabled or busy      top_queue_reg_writes
JOBS counter and its clear                      top_jobs_counter
fault record write error                        top_fault_write_error
fault ring of size 0, size and head writes      top_fault_ring_regs
strobed QCTRL and QSTATUS writes                top_queue_strobes
quiesce and abort of a parked job               top_quiesce_parked
offsets above 2^31, threshold below −2^32       top_stress_offsets
context of 131,072 tokens                       top_stress_max_context
read latency from 1 to 700 cycles within a job  top_stress_latency_swing
append header accepted with its body withheld   top_stress_quiesce_mid_packet,
                                                top_stress_malformed_held
append header in the cycle before a key read    top_stress_header_race
rings of 65,536 entries                         top_stress_ring_sizes
bases carrying across bit 32 and ppn 2^23 − 1   top_stress_address_extremes
==============================================  =============================

Running
=======

``make test`` runs every line of ``dv/tests/tests.txt`` with outcome ``pass``,
once per seed, with ``dv/tb/tb_top.f`` and the RTL list of the small build,
or of the large build for a name ending in ``_large``. The coverage runs
take the small-build cases only, because their Verilator bench is built for
the small build. ``make perf`` runs the lines with outcome ``perf``. The
vectors are written by ``make cases`` or ``python3 dv/model/gen_cases.py``
(NumPy and ml_dtypes are needed). ``python3 dv/model/bsk_model.py`` runs the model's own
self-check: the plane bounds bracket the exact score, the two BF16 rounding
paths agree on random and tie quotients, the survivor set equals the rule of
the specification, and the output of a random job lies within its bound.

The rows of each build run as one batch of the simulator, whose bench is
built once for every seed and shared by the rows of that seed. A row that
repeats the seed and plusargs of an earlier row of the same case runs once.

Coverage runs
-------------

Line and branch coverage are measured in Verilator over the RTL files, with
the hierarchy dropped so that a line counts once however many instances hold
it. Each of the two figures must reach 90%. A line that simulation cannot
reach is listed in ``dv/cov/exclusions.txt`` with its reason. Every cover
point of ``dv/cov/bsk_cover_top.sv`` must be hit. The cover statements of
the checkers and of the formal harnesses' simulation benches are reported
without a requirement.

The following table gives the runs of the two coverage targets.

=========================  ====================================================
Target                     Runs
=========================  ====================================================
``make coverage``          every unit bench with seeds 1 to 3, and the
                           small-build cases of the cover-point table with
                           the error cases behind its row of fault causes,
                           which ``dv/cov/ci_cases.txt`` lists. CI runs this
                           set.
``make coverage-full``     every unit bench with seeds 1 to 3, and every
                           small-build case with outcome ``pass``
=========================  ====================================================

Gate-level Simulation
=====================

``make gls`` runs the synthesized small-build netlist (``GLS_NETLIST``, by
default the output of ``make synth``) with the ASAP7 cell models of the
platform and the behavioural models of the register-file macros in
``rtl/common/macros``. The run is four-state and starts from X, with no
random start state. Specify paths and timing checks are off, so the run
checks function only. It has two parts.

* ``gls-reset`` (``dv/gls/tb_gls_reset.sv``) holds every input idle and known,
  holds rst_n low for 4 cycles and releases it. From the second edge in reset
  every control output (the valid, ready and response outputs of the
  register slave, the read and write masters and the append stream, and
  ``irq``) must be known and every valid, ready and ``irq`` low. From the
  third cycle after release, and for 200 cycles, every control output must be
  neither X nor Z. The same bench is then run without reset and must fail, so
  an unknown output is shown to be caught on the netlist.
* ``gls-case`` plays one top-level case (``GLS_CASE``, by default
  top_main_offset_max) through ``dv/tb/tb_top.sv`` built with ``BSK_GLS``.
  Records and outputs are compared as in the RTL runs. The netlist keeps no
  ``bsk_cluster``, so the survivor monitor is not bound and survivors and
  scores are not compared.

Two small-build netlists were run, both from ``make synth``: the one of the
release before the command processor's quiesce fix (1,186,480 cells) and the
one of the release with the fix and the command processor's later timing
changes (1,118,584 cells). The results, measured on a shared machine, are
given in the following table.

=================  =========================================  ========================================  ===========  ===========
Netlist            Part                                       Result                                    Wall time    Peak memory
=================  =========================================  ========================================  ===========  ===========
Before the fix     ``gls-reset``                              passed, every control output known from   17 s         1.7 GiB
                                                              the first cycle after release
Before the fix     ``gls-reset`` without reset                failed as required, 11 of 14 control      not timed    not timed
                                                              outputs unknown
Before the fix     ``gls-case`` with top_main_offset_max      passed, 8,875 cycles, 1,024 output        3 min 4 s    2.9 GiB
                                                              elements bit-exact, record equal
With the fix       ``gls-reset``                              passed, as above                          18 s         1.7 GiB
With the fix       ``gls-reset`` without reset                failed as required                        not timed    not timed
With the fix       ``gls-case`` with top_main_offset_max      passed, as above                          2 min 21 s   2.8 GiB
With the fix       ``gls-case`` with                          passed, 11,481 cycles, done 6 cycles      2 min 11 s   2.7 GiB
                   top_quiesce_error_record_wait              after the request, both records equal
=================  =========================================  ========================================  ===========  ===========

The reset check before the fix ran with an earlier bench that held rst_n low
for five edges instead of four.

Without its build of about 20 s, the case runs at about 70 cycles a second,
so most of the reset check's time is the build of the netlist.

The large build's netlist is not run, nor a netlist of the command
processor's changes to dispatch readiness that followed the second one.

Directed Tests from the Models
==============================

The cases below are rows of ``dv/tests/tests.txt`` and run in ``make test``.
The first five come from the counterexamples of the Murphi models
(``make model``, described in ``formal/murphi/README.rst``).

=========================  =========================================================
Case                       Sequence and check
=========================  =========================================================
top_append_race            Entry A maps ppn P with a cold cache. A job without a
                           fence translates its run for sector s. A packet for a
                           token in sector s is accepted through A with its fill
                           and write responses held. No read of sector s of P may
                           be issued from header acceptance to the packet's last
                           write response. A fenced job submitted after the header
                           must match the model with the new token.
top_fork_append            Tables A and B at different bt_base both map entry 1 to
                           ppn 7. A job on B translates, then token 70 is streamed
                           through A with its fill and writes held. No read of ppn
                           7 sector 1 until the last write response, and no key
                           read at all while the packet is untranslated.
top_stale_fill             Entry 5 maps ppn 100 with a cold cache. Job A misses and
                           its fill is held. A is aborted, entry 5 is rewritten to
                           ppn 200 and invalidated, job B is submitted on entry 5
                           and the old fill is released. B never reads ppn 100. A
                           variant returns SLVERR on the held fill, and B must not
                           be faulted.
top_epoch_replay           Two jobs and one packet miss on entry A with both fills
                           held. Two invalidates are started, the second pending.
                           The fills are released. The jobs complete with the
                           current table, the packet is written, and both
                           invalidates finish within 1,000 cycles of the last
                           affected return or response.
top_dropped_packet         A packet through invalid entry A gives an ENTRY_INVALID
                           fault record and a job on entry B completes. A is fixed
                           and invalidated, the packet is resent and a fenced job
                           on A sees the new data. Table size plus one faulting
                           packets and then a good one are accepted.
top_fill_epoch_count       A job misses on entry A (ppn 1) with its fill held and is
                           aborted. A is rewritten to ppn 2 and two invalidates are
                           issued back to back. The second does not complete until
                           the fill is released, and later jobs read only ppn 2.
top_xlate_pipe_sweeps      The INV_CMD write is moved from -3 to +3 cycles around a
                           cached lookup, the fill arrival around the flip cycle,
                           and a second run on an uncached entry reaches stage 1 as
                           the fill returns. No read of the old page after done,
                           and no hang.
top_quiesce_writeback      A queue is quiesced as its job enters writeback with a
                           600-cycle write latency. Done comes within 1,000 cycles
                           of the last affected read, busy stays set until the
                           record lands, and the record is the job's own.
top_quiesce_final_plane    A quiesce arrives while the job's last key plane is in
                           flight. Done within 1,000 cycles of the last affected
                           read, every credit returned, and the job runs again to
                           the model's result when the queue is enabled.
top_fence_park             Queue 0's job waits on an append fence that queue 1's
                           output produces. Queue 1 runs to completion, and queue 0
                           runs once the packet's header is accepted.
=========================  =========================================================

``python3 dv/model/bsk_append.py`` checks the append writes against the page
layout of the case generator. Both run in ``make model-check``.
