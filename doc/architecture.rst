..
   ============================================================================
   architecture.rst : Bisoke-ATTN microarchitecture
   ============================================================================

##############################
Bisoke-ATTN Microarchitecture
##############################

.. sectnum::
   :suffix: .

.. contents:: Contents
   :depth: 2
   :local:

==========
Design
==========

Bisoke-ATTN is built around lane clusters that each run one attention job. A
cluster scores the key planes of one job against its query group, keeps the
scores and live bits of its open tiles in a scoreboard, and turns the
survivors of each retired tile into softmax weights and value accumulations.
Shared units around the clusters take descriptors from the host, translate
block-table pages, schedule every read of the block, append new rows to the
cache and write results back. The behaviour seen at the ports is specified in
the interface specification. This document describes how the block is built.

The block diagram below shows one cluster and the shared units.

.. code-block:: text

                  +---------------------------------------------+
   AXI4-Lite ---->|                  cmd_proc                   |----> irq
                  +---------------------------------------------+
                       | job start, stop                  | records
                       v                                  v
   +------------------ cluster c -------------+     +-----------+
   |                                          |     |           |
   |  query_loader                            |     | writeback |----> AXI4 write
   |       |                                  |     |           |
   |       v                                  |     +-----------+
   |  lane_array <----> scoreboard            |        ^     ^
   |    |    ^              |                 |        |     | append writes
   |    v    |              v                 |        |     |
   |  threshold          softmax              |        |  +-----------+
   |                        |                 |        |  | kv_append |<---- AXI4-Stream
   |                        v                 |        |  +-----------+
   |                      v_unit ---- acc ----+--------+        |
   |                                          |                 | in-flight table
   +------------------------------------------+                 v
         ^                                               +-------------+
         | query rows, key beats, value beats            | fetch_sched |<---> AXI4 read
         +-----------------------------------------------|             |
                                                         +-------------+
                                                                ^
                                                                | lookups
                                                         +-------------+
                                                         |  bt_xlate   |
                                                         +-------------+

=========================
Builds, Clusters, Ports
=========================

The top level ``bsk_attn_top`` takes one parameter, BUILD, and derives every
size from it. The two builds are compared in the following table.

=================================== =============== ===============
Item                                Small build     Large build
=================================== =============== ===============
BUILD                               0               1
Query group, GROUP                  8               16
Clusters                            1               4
Lanes                               32              128
Tokens per scoreboard slot          4               2
Value MACs                          128             512
Read ports                          1               2
Clusters per read port              1               2
Write ports                         1               1
=================================== =============== ===============

Cluster c is bound to read port (c mod 2). The command processor, translator,
append unit, fetch scheduler and writeback are instantiated once. The query
loader, lane array, scoreboard, threshold unit, softmax and V unit are
instantiated once per cluster inside ``bsk_cluster``, where the query loader
and the lane array form one layout unit, ``bsk_lane_core``. In the large build
each cluster registers the job's start, context and stop at its border, with a
copy of start and stop for each unit, so its units see them a cycle after the
fetch scheduler. Every unit takes its sizes as parameters, so that the formal
proofs can run at H = 4, 4-bit keys and 8 tokens.

=======
Units
=======

The units and what each holds are listed in the following table.

=============================== =================== =========== ==============================================================
Unit                            Module              Instances   Holds
=============================== =================== =========== ==============================================================
Command processor and CSRs      bsk_cmd_proc        shared      Registers, 8 queues, arbiter, dispatch, settings, interrupt,
                                                                fault ring, record writer, performance counters
Block-table translator          bsk_bt_xlate        shared      64-entry translation cache, checks, fills, invalidate, epochs
KV append unit                  bsk_kv_append       shared      Stream parser, row-to-plane transpose, strobed writes,
                                                                in-flight packet table
Plane fetch scheduler           bsk_fetch_sched     shared      Run engines per cluster, read client arbiter, AR issue,
                                                                reorder buffer per port, append hazard check
Query loader                    bsk_query_loader    per cluster Query rows, sums P and N, margin table, visible ends
Lane array                      bsk_lane_array      per cluster 32 masked adder trees, score accumulate, bounds, prune compare
Scoreboard                      bsk_scoreboard      per cluster Score and live RAM, slot pool, tile retirement, final filter
Threshold unit                  bsk_threshold       per cluster Tile lower-bound maxima per query, committed maximum,
                                                                threshold broadcast
Online softmax                  bsk_softmax         per cluster exp2 table and interpolation, weights, rescale factors
V unit                          bsk_v_unit          per cluster Value run requests, staging, row reassembly, MACs,
                                                                accumulators and denominators
Writeback                       bsk_writeback       shared      Reciprocal, normalization, BF16 rounding, write master,
                                                                record writes
=============================== =================== =========== ==============================================================

The command processor is split into register file, queue control, arbiter,
descriptor fetch, dispatch, fault ring and counter modules, and the fetch
scheduler into run engine, run pool, tile ring, tile retirement, slot release,
client request, burst translation, burst split, read arbiter and AR issue
modules, and the translator into its lookup pipeline (bsk_xlate_lookup) and
invalidate queue (bsk_xlate_inv), to keep each file within its size limit.
Writeback keeps its normalizer (bsk_wb_normalize), its write ID and response
logic (bsk_wb_resp) and the register slice of its data channel (bsk_wb_slice)
in modules of their own.

The append unit is split into intake, writer and response modules, and the
write arbiter ``bsk_wr_arb`` joins its writes to those of writeback.

=====================
Unit Interfaces
=====================

Units meet through SystemVerilog interfaces with modports. A transfer takes
place in a cycle where valid and ready are both high. An event interface has
no ready, and its receiver takes one transfer every cycle. The interfaces are
listed in the following table.

======================= =============================== ===============================================================
Interface               From, to                        Carries
======================= =============================== ===============================================================
bsk_job_if              cmd_proc, every cluster unit    Start pulse with the job context, stop pulse
bsk_rd_if               read clients, fetch_sched       Read request (address, beats, tag) and routed response beats
bsk_query_if            query_loader, lanes and others  Query rows, margin tables, visible ends, H select
bsk_key_beat_if         fetch_sched, lane_array         One key plane sector with its plane, tile, slots and run
bsk_sb_port_if          lane_array, scoreboard          Slot read and write, retirement stall
bsk_beat_result_if      lane_array, fetch_sched         Event per scored slot: live, finished, lookahead
bsk_lb_if               lane_array, threshold           Lower bounds per query, thresholds per open tile and query
bsk_tile_ctrl_if        fetch_sched, scoreboard,        Tile open, tile commit with M(t) and the old maximum
                        threshold
bsk_slot_if             fetch_sched, scoreboard         Slot reservation, allocation and release
bsk_retire_if           fetch_sched, scoreboard         Finished slots of the oldest tile, in token order
bsk_surv_if             scoreboard, softmax             Tile start, slot scores with keep bits, tile end
bsk_weight_if           softmax, v_unit                 Rescale factors per query, weight mantissa and exponent per lane
bsk_vrun_if             v_unit, fetch_sched             Value run requests and value beats with staging index
bsk_acc_if              v_unit, writeback               Accumulator chunks of 32 elements with the row's denominator
bsk_xlate_if            fetch_sched, append, bt_xlate   Lookup, translation with epoch, epoch release
bsk_append_table_if     kv_append, fetch_sched          In-flight packets, translated flag and physical sector
bsk_fault_if            fetch, xlate, append, writeback Fault records to the command processor
bsk_job_err_if          fetch_sched, bt_xlate           Event: a cluster's job failed, with its status
bsk_rec_if              cmd_proc, writeback             Completion and fault record writes and their responses
bsk_wb_done_if          writeback, cmd_proc             Writeback entry per cluster, output rows written
======================= =============================== ===============================================================

A job is started with a one-cycle ``start`` pulse and its context, which the
command processor holds until the next start. ``stop`` tells every unit of a
cluster to drop its job. Each unit then discards its state, returns its
credits and raises its ``idle`` output. The command processor waits for every
idle of the cluster, including the per-cluster idles of the shared units,
before it writes the stopped job's record or dispatches again.

===========
Pipelines
===========

Key Path
========

The fetch scheduler opens tiles of 256 tokens in token order, up to 16 per
cluster. Scoreboard slots are reserved one page at a time, for the sectors of
the page that hold a visible token. Only the youngest tile, the one being
opened, can wait for slots, and every older tile already holds all of its
own, so the wait always ends. Ready runs wait in a pool of 16 per cluster,
from which the oldest tile's run is taken first, and the longest one when
fewer than eight read IDs are free. Each page's live sectors at
a plane form runs of adjacent sectors, and each run is one burst, capped by
the active burst cap.

A key beat carries one 64-byte plane sector. The lane array spends one cycle
per scoreboard slot of the beat, which is one cycle at H = 128 in the small
build and two cycles at H = 64 or in the large build. Lane n of a slot scores
query (n mod GROUP) against token (n / GROUP) of the slot. The lane pipeline
has six stages:

1. to 3. a three-stage masked adder tree that forms D_k, 19 bits wide,
4. a shift and accumulate into the 31-bit score read from the scoreboard,
5. the upper and lower bounds from the margin table,
6. the strict prune compare against the threshold and the scoreboard write.

Plane 0 takes no score from the scoreboard, and its live bits come from the
visible ends. The accumulate stage takes a slot's score and live bits from the
nearest beat of the same slot ahead of it in stages 4 to 8, which hold every
write that its scoreboard read missed, so any number of a slot's beats may
follow each other on consecutive cycles. A live mask taken from a beat that
has not yet been pruned is completed at the compare stage, and the lane array
checker asserts that every beat's plane is its slot's next plane. After each
slot the lane array reports whether any pair of the slot is still live, and
the scheduler combines the slots of a sector. A sector with no live pair
releases its slot once no beat for it is in flight.

The beat index that picks a lane's token from the beat register is repeated
once for every two lanes as a one-hot select for each head size, like the
stall, so that each copy selects the key bits of two lanes through one
AND-OR level.

After a read error the scheduler withholds every later key beat of the job
from the lanes, so a lookahead plane never arrives without the plane below it.
A key window per read port opens at the address handshake of a job's first
key burst and closes at its last key beat. Its cycles and the beats the port
accepted in it are added to KEY_CYCLES and KEY_BEATS at each key beat, so the
counters see exactly the window the bandwidth target is defined on, as the
union of the clusters' windows in the large build. ``m_axi_rready`` is
``rst_n``, because reorder-buffer space is reserved at AR issue.

A beat takes four cycles from the head of its stream in the reorder buffer to
the stream's output queue of five entries. The entry is selected, the beat
and its burst record are read from their RAMs, the record is decoded and the
slot word looked up, and the beat is loaded. The AR channel passes through a
two-entry register slice, so ``m_axi_arready`` reaches only the slice's
registers.

Threshold
=========

The threshold unit keeps a maximum lower bound T(t) per open tile and query,
and the committed maximum G per query. Each cycle it takes the lower bounds of
the scored slot, and it broadcasts a registered threshold per open tile and
query. The broadcast can lag the bounds by a few cycles, which is safe because
thresholds only rise. When the oldest tile retires, the scoreboard asks for
M(t) = max(G, T(t)) and the old G, and the threshold unit updates G.

T(t) is held in a RAM of one word per tile index, with GROUP maxima of
BOUND_W + 1 bits in a word. Each lower bound is read on the bus cycle, merged
in the next cycle and written back, and the word written in the cycle before
is forwarded over the read. An opened tile reads as minus infinity until its
first write, so opening takes no write port. A second copy of the RAM takes
the same writes and is read every cycle at the tile that will be oldest in
the next cycle, so the word is ready on the first cycle of a commit. This
relies on the scoreboard committing only the oldest tile. The running maximum
of each tile index takes the word just written as its own term, because it
already holds every earlier word of the tile. The index that takes G is marked
by a one-hot copy of the oldest index.

Retirement and Final Filter
===========================

The oldest open tile retires when every sector of it has finished plane 11 or
died. The scheduler lists the tile's finished slots in token order, and the
scoreboard reads each slot, applies the final filter S ≥ M(t) − offset and
sends the slot to the softmax with its keep bits. The scoreboard is two banks
split by slot parity. Retirement reads use the bank the lane pipeline is not
using that cycle. A retirement read that has waited a set number of cycles
takes its bank and stalls the lane pipeline for one cycle, so retirement
cannot starve. The stall register is repeated in the scoreboard, once for
every two lanes and once for the lane array's per-query registers, so that
each copy enables about 1,400 of the lane array's 23,000 registers.

Each bank is built as SB_WRITE_COPIES column groups of 256 bits. The lane
array registers the write slot once for each group, and each group takes its
write address from its own copy, so that no register drives the address pins
of more than eight macros. Each group's write enable takes the bank bit of its
own copy. A bank reads at the lane slot whenever the lanes ask for it and at
the retirement slot otherwise. The lanes' request is a register without the
stall term, and the bank that a stall hands to retirement is registered a
cycle ahead for each group, so the read address waits on neither the stall nor
the retirement arbitration. The banks read in every cycle out of reset,
because read data is used only in the cycle after its read. The lane slot
comes from a register copy of the stage 1 slot. The slot pool holds the head
of its free list in a register, which keeps the list's read multiplexer off
the path to the scheduler's slot tables. It also registers each reservation as
it arrives and adds it to its counters a cycle later, while the free count and
the allocation ready signal take the registered reservation into account at
once, so the scheduler sees the same counts in every cycle.

Softmax
=======

The softmax turns each kept pair into a weight carried as a 16-bit mantissa
and a 6-bit exponent, and computes one rescale factor per query and tile in
the same form. The exp2 path has six stages:

1. subtract and clamp,
2. the scale multiply of the low and high halves of the difference,
3. the sum of the two partial products,
4. shift, clamp and table lookup,
5. the interpolation multiply,
6. add and shift into the output entry.

It evaluates eight weights a cycle, so a tile's weights take less time than
its key phase. A weight is never rounded to zero and no pair is dropped for a
small weight. Pairs whose weight exponent is 28 or more are counted for the
completion record.

V Unit
======

The V unit requests value runs of adjacent sectors in one page that hold a
kept pair. Staging is allocated per sector and holds 20 sectors, one round
trip of value traffic at full rate. A weight buffer holds two tiles of
weights, so the softmax can work ahead by one tile. The V unit reassembles each
token's INT12 row from its 12 value planes, and its 128 MACs process one
(query, token) pair a cycle at H = 128 and up to two at H = 64. Each product is
shifted by its weight exponent into a 58-bit accumulator with 12 fraction bits
below the mantissa, and the denominator is a 46-bit sum built the same way.
Before a tile's pairs are added, each query's accumulators and denominator are
multiplied by the tile's rescale factor, and the rescale is skipped when the
maximum is unchanged.

The accumulators are held in four RAM banks of 32 elements (one chunk) per
word and one word per query. At H = 128 bank k holds chunk k of every query.
At H = 64 query q holds its two chunks in banks 2·(q mod 2) and
2·(q mod 2) + 1, so a pair is formed only from two queries of opposite parity.
The lower 64 MACs feed banks 0 and 1 and the upper 64 feed banks 2 and 3. At
H = 64 the even query of a pair takes the lower half, so MAC chunk k always
feeds bank k and no multiplexer sits between the MACs and the banks.

Each bank is built from three RAMs of 11, 11 and 10 elements, 41 register-file
tiles in all. Every RAM has its own registered copy of the read and write
address and enable, and its write data comes from a register, so no RAM pin
is driven by logic. Three is the largest split that keeps each RAM above the
wrapper's macro threshold at 8 words. The pipeline is given in the following
table, counted from the cycle in which issue registers the pair.

=========== ================================================================
Cycle       Step
=========== ================================================================
1           Row reassembly from the sector buffers, weight copies per 8 MACs
2           Multiply, bank read address and enable registered
3           Exponent shift, read at the RAM pins, forwarding compare
4           Sum of the stored word and the term, write data registered
5           Write at the RAM pins
=========== ================================================================

A word is therefore written two cycles after its read, and the two pairs
ahead of a read can hold newer sums than the RAM. The write data register
and a copy of it one cycle later serve as forwarding registers, the nearer
taking precedence. The address compare is made in the pin cycle and
registered as one select per half element. One valid bit per bank and query
stands for the clear at job start, and an unwritten word reads as zero.

The value staging RAM is written a cycle after a beat arrives and read a
cycle after the loader decides, both from registers. The weight buffer is
split by width into four RAMs, each with its own read and write pointers, so
no pointer drives more than a quarter of the tiles. A slot record's last
pair is told from its keep mask alone, so the weight buffer's read enable does
not wait for the two lane searches of the pair.

The rescale and the drain read one chunk a cycle through the same registered
ports. A chunk waits in the bank's read register until the chunk register
takes it, and the chunk register is both the rescale operand and the output
to writeback. A rescaled chunk is written six cycles after its read. The
drain reads only while at most one chunk is held past the current cycle, so
with writeback always ready it sends two chunks every three cycles.

Writeback
=========

Writeback takes each query's accumulator row in chunks of 32 elements,
computes the reciprocal of the denominator from a table and one Newton step,
and multiplies to estimate each quotient. The truncated estimate is the
rounded result or the BF16 value below it, and an exact compare of the
accumulator against the denominator times the midpoint of the two decides
between them, ties to even. The estimate multiplies the top 16 bits of the
normalized accumulator by a 16-bit reciprocal and lies within 2^-12 of the
quotient, which is well inside the half BF16 ulp that the choice between the
two candidates needs. The reciprocal is shared by the 32 elements, and the
denominator fields that they read are registered once for every eight
elements. The normalizer takes one chunk a cycle with a latency of 6 cycles,
and writeback writes full 64-byte lines.
A job has entered writeback when its first accumulator chunk is accepted.
Writeback takes one job at a time and picks the next job's cluster in round
robin. Normalized lines wait in a 64-beat buffer, and the output of up to two
jobs can be queued for the write port. Output rows go out in bursts of at most
16 beats, split at every 4 KiB boundary.

Writeback arbitrates output rows and completion and fault records by burst
in round robin, and ``bsk_wr_arb`` alternates its bursts with those of the
append unit. The arbiter keeps an address it has presented until it is
taken, and a four-entry queue of granted sources passes the data of each
burst whole and in address order. Write data leaves writeback through a
two-entry register slice, so ``m_axi_wready`` reaches only the slice's
pointer and count flops, and a burst can be granted while the last beats of
the previous one still wait in the slice.

Responses are routed by ID. Writeback takes every response at once, registers
its ID and looks up the write ID table a cycle later. Record writes report
their response to the command processor, and the end of a job's output rows is
reported with its write error flag. A completion record whose write fails
makes writeback emit a RECORD_WRITE fault record (source 4). Its write ID
stays in use and joins a queue of failed IDs, and the fault record is built
from the ID's table entry when the fault output is free. Writeback therefore
never holds ``m_axi_bready`` low. A fault record whose write fails emits none,
so that a broken fault ring cannot loop, and the fault ring logic puts that
failure into FAULT_LAST itself.

========================
Control and Ordering
========================

Queues and Dispatch
===================

Each queue owns a submission ring and a completion ring. A queue is eligible
when it is enabled, not stopped, not busy, holds a descriptor, has completion
space and has no quiesce or abort request. The arbiter serves eligible queues
by weighted round robin. The busy bit of a queue is set at descriptor fetch
and clears after the job's completion record has been written, or when the job
returns to its ring. It therefore keeps one job in flight per queue and tells
the host when the queue's buffers are free. An interrupt cause reports a busy
bit that falls on a queue that cannot start another job by itself.

A job whose append fence is not yet met is parked in its queue. It holds no
cluster and does not hold the arbiter, so other queues keep running, and the
job whose output produces the awaited append is never blocked behind it. A
parked job is not in flight for a settings commit, and a quiesce or abort
removes it. It is dispatched when the append count reaches the fence.

A settings commit stops dispatch, waits until no cluster runs a job, and
copies the shadow settings to the active set in one cycle, so no job sees a
mix of the two.

Translator
==========

The translator caches 64 block-table entries as four lines of 16 entries.
Each line is filled by one 64-byte read and is replaced in round-robin order.
Up to four fills are in flight. They are read through port 0, whose reorder
buffer returns them in order. Each read port has its own lookup pipeline. The
first stage forms the entry address and checks the page bound, and the second
answers a hit or waits for the fill of its line, so a miss stalls the later
lookups of that port until the fill returns. When a lookup is answered, the translator also fetches the line that
holds the entry of the next tile's first page, if that page is below
bt_length and the line is neither cached nor being filled. Misses take the
fill port before this read-ahead.

Every translation carries a one-bit epoch, and the translator counts per
epoch the lookups, fills, translated reads and append writes still
outstanding. A lookup takes its epoch and increments that epoch's count at the
edge where it enters the second stage, so no translation slips between an
epoch flip and its count. A fill is counted in its own epoch until it returns.

Only entries whose valid bit is set are marked usable when a line is
installed. A lookup of an invalid entry therefore misses, fills the line again
and is answered from the returning data, so an entry that the host makes valid
is seen at the next lookup without an invalidate.

The command processor passes each accepted INV_CMD write as a one-cycle start
with the range it captured at the write. The invalidate queue (bsk_xlate_inv)
holds the command for one cycle, in which it forms the first and last line of
the range, and starts it when no invalidate runs or in the cycle where the
running one completes. The start drops every cached line that holds an entry
of the range, marks every fill in flight stale and flips the epoch. A fill
sent or returning in that cycle counts as old, and the drop wins over its
install. The running invalidate completes in the first cycle after the flip in
which the old epoch's count is zero, and ``inv_done`` is a registered pulse
one cycle later. The command processor counts accepted commands, so it passes
at most two, and reports the second as pending.

A stale fill installs nothing and answers no lookup, but it stays counted in
its epoch until it returns. A lookup waiting in the second stage when the
epoch flips moves its count to the current epoch and reads the cache again in
the next cycle. Its line was dropped or is cached with the new content, so it
either hits a line installed after the flip or issues its own fill, because
only fills that are not stale can be joined. A fill read error faults only the
lookups waiting in the second stage at its return.

A ``stop`` of a cluster marks the lookups of that cluster in both stages as
removed, also when the response register is busy. A removed lookup is answered
at once with the fault bit set and cause NONE, issues no fill and reports
nothing, so a later fill error cannot reach the next job of the cluster.

The append unit has a lookup pipeline of its own after the scheduler's ports.
It shares the cache, the fill table and the epoch counts, reads no ahead and
is never removed by a stop. Its faults go back in the response only, and the
append unit writes the APPEND_XLATE record. Its ``req_cluster`` is ignored,
and it does not take part in the per-cluster ``idle``.

Lookup Protocol
---------------

Every lookup port of bsk_xlate_if works as follows, for the scheduler's read
ports and for the append unit alike.

1. A lookup is taken in a cycle where ``req_valid`` and ``req_ready`` are both
   high. The lookups of one port are answered in the order they are taken,
   and ``rsp_tag`` returns ``req_tag``.
2. A response is held until ``rsp_ready`` is high. Every response, including
   a faulted or removed one, carries ``rsp_epoch`` and holds one count of that
   epoch.
3. The client gives the count back with a one-cycle ``release_valid`` and
   ``release_epoch`` equal to ``rsp_epoch``, at most one a cycle per port. A
   faulted response is released when it is taken. A translation used for a
   read is released at the read's last beat, and one used for an append write
   at that write's response.
4. A translation may be used for reads or writes only until its release. A
   client that gives back a translation to repeat the lookup releases it
   first.

The signals of one port are listed in the following table.

=================== ========= ============================================================
Signal              Direction Meaning
=================== ========= ============================================================
req_valid           to xlate  A lookup is offered
req_ready           to client The lookup is taken in this cycle
req_cluster         to xlate  Cluster of the job, ignored on the append port
req_bt_base         to xlate  Block-table base of the sequence
req_lpage           to xlate  Logical page
req_bt_length       to xlate  Entries in the table, a page at or past it faults PAGE_BOUND
req_tenant          to xlate  Tenant compared with the entry when the check is on
req_tag             to xlate  Returned with the response
rsp_valid           to client A response is held
rsp_ready           to xlate  The response is taken in this cycle
rsp_ppn             to client Physical page number
rsp_fault           to client The translation must not be used
rsp_cause           to client Fault cause, NONE for a lookup removed by a stop
rsp_entry           to client Entry as read, 0 for PAGE_BOUND and FILL_READ
rsp_epoch           to client Epoch of the translation
rsp_tag             to client req_tag of the lookup
release_valid       to xlate  One translation of release_epoch is given back
release_epoch       to xlate  Epoch of the translation given back
=================== ========= ============================================================

The translator also gives out two pulses for the performance counters.
``perf_lookup`` marks one lookup answered from the cache or from a fill, and
``perf_miss`` one lookup answered from a fill. Removed lookups and those that
fault PAGE_BOUND or FILL_READ count in neither. Several ports can answer in one
cycle, so the events are kept in counters of 255 and given out one a cycle.
The top level names them ``perf_xlate_lookup`` and ``perf_xlate_miss``.

Append Unit
===========

The append unit parses packets from the stream, transposes each K and V row
into 12 plane sectors and writes only the token's bytes with strobes. A packet
is registered in the in-flight table in the cycle its header is accepted,
before it is translated. The header acceptance is the ordering point for
attention reads. The unit counts accepted headers for the append fence and
backpressures the stream while the table is full.

The table has eight slots, taken at the tail in header order and retired at
the head in the same order. Every step visits the slots in that order, so the
unit needs no search. A packet passes the steps given in the following table,
and each step works on a later packet while the next step works on an earlier
one.

=================== =========================================================================
Step                Work
=================== =========================================================================
Intake              Checks the header, registers the slot, writes the K and V beats into the
                    packet buffer (eight beats per slot), and ends a malformed packet
Lookup              Sends logical page token / 64 to the translator's append port, tagged
                    with the slot
Addresses           Three stages after the translation form the page base (3 or 6 times
                    ppn in 4 KiB units), the key sector address and the value sector
                    address, and where the value burst crosses 4 KiB
Writer              Loads one row at a time into one of two row registers and writes it out
                    plane by plane, value row first, while the other row register is loaded
Responses           Counts the responses of the oldest packet with writes, frees the slot
                    and gives back the epoch count
=================== =========================================================================

A row register holds the 12 low bits of each element. Plane k of a row is bit
11 − k of every element. The writer repeats the plane in every token position
of the 64-byte beat and strobes only the token's own bytes, so no shifter is
needed on the data. A packet's writes are 24 beats in 13 or 14 bursts, and the
next row is loaded in 2 to 4 cycles, so the write data channel stays busy while
packets wait. With no backpressure and no translation misses, the unit's
write data channel carried 1,440 beats of 60 packets in 1,440 to 1,444 cycles
(``make unit-kv_append``, phase full rate). A packet is written only after its last beat has arrived, so a
packet dropped for its format never writes.

Every append write carries write ID 15, so the responses come back in issue
order and belong to the oldest packet with writes unanswered. The same rule of
AXI4 keeps two packets for one sector in header order in memory. Writeback
keeps IDs 0 to 14. Translation faults, format errors and the first write error
of a packet each produce one fault record, passed through a one-record
register per cause to the fault merge.

The fault merge takes the records of the fetch scheduler, the translator,
writeback and the append unit in rotation. Its grant is a register, chosen
a cycle ahead and kept while the granted record waits for the command
processor. A source's valid and record therefore reach the command
processor through one select and not through the arbiter, and a record
whose source does not hold the grant waits one cycle.

The fetch scheduler compares every translated key and value run with the
table in the cycle that AR issue takes it, so a packet registered while the
run waits for a read ID still holds it. A run taken by AR issue raises
ARVALID in the next cycle, so the table alone would let a run compared in a
header's own cycle reach the bus after the header. The intake therefore
registers a flag in the cycle before it can take a header, and the flag
holds every run. A header waits one cycle for the flag, except straight
after reset or the last beat of a packet, where the flag is already set. A run is held while any registered
packet is untranslated, or while its physical sector (kv_base, ppn, sector)
matches a translated packet. Comparing physical sectors catches a run that
reaches the same page through another block table, as after a fork or a table
copy. No new lookup starts while a packet is untranslated. A held run releases
its translation and count and waits in a replay queue of eight runs. Only the head of the queue is looked up again, at most
once every 16 cycles, ahead of new lookups, and the value runs of a cluster
queue behind a held value run so that value beats keep their run order.

A packet's entry clears when all of its issued writes have responded. A
dropped packet, after a format error or a translation fault, clears as soon as
the writes it already issued have responded, and at once when it issued none,
so a fault never leaves a sector locked.

Protocol Models
===============

The ordering of append, translation and invalidate is checked by two Murphi
models at the smallest sizes at which requests collide. ``make model`` runs
both outside CI. The models,
their sizes, their properties and the counterexamples of the rules they
rejected are described in formal/murphi/README.rst. The rules they fixed are
stated in sections "Append and Attention Reads" and "Invalidate and Lookups"
of the interface specification.

The message model treats key runs and append packets as clients of the
translator, and takes each lookup, fill, invalidate, packet and read as an
atomic step. A message that its receiver does not expect stops the run with
an error. It checks that no client or cache entry holds a translation whose
invalidate has completed, that the epoch counts equal their holders, that no
read is issued to a sector with an accepted, unfinished append, that a fenced
read returns every packet its fence covers, and that every run, packet and
invalidate can finish without deadlock. The pipeline model follows the
translator's lookup pipeline one clock edge per rule, with the cache entry,
fill table, waiting lookups and both epoch counters as registers. It checks
the same translation properties and that waiting lookups wait only on fills
in flight.

The models leave the following out:

* the message model runs two start states apart, so the remap case has no
  append traffic and the append case has no aborts and no fill read errors,
* its held runs wait for the holding entry to change instead of retrying,
* a run covers one sector of one page, and an append writes two planes of one
  sector rather than 24 sector writes,
* bounds, tenant and pool checks are folded into one fault,
* key read errors, quiesce, fence and settings commits are not modelled,
  because they release counts the way an abort does,
* the pipeline model has one block-table entry and no append traffic, a read
  is one event, and the order between fills is free.

The results of a run of ``make model`` are given in the following table.

=================== =============== =========================================
Model               States          Result
=================== =============== =========================================
Message model       3,876,628       No error, within the five-minute limit
Pipeline model      21,350          No error, within the five-minute limit
=================== =============== =========================================

Quiesce, Abort and Fence
========================

A quiesce, abort or cluster fence stops a job at a run boundary unless the job
has entered writeback. The run engine issues no more runs and drops its queued
runs, every issued read returns and is dropped at the reorder buffer, and the
job's slots, tiles, staging sectors, epoch counts and read IDs are released. A
quiesced or fenced job returns to its ring and is fetched again later. An
aborted job gets an ABORTED record. A job already in writeback retires with
its own record, so write latency never delays the stop. The done bit is set
once no cluster holds a job of the queue that a stop can reach or that is
still stopping. A completion record that has left its cluster and waits for
the write channel keeps only the busy bit set. Exactly one record is
written per retired job, and when an error and an abort meet, the first to
reach the command processor decides the status.

=========
Credits
=========

Every resource that can run out is a credit counted by its owner. The credits
are listed in the following table.

=============================== =============== ================== ====================================================
Credit                          Owner           Count              Taken, returned
=============================== =============== ================== ====================================================
Read IDs                        fetch_sched     64 per port        At AR issue, at the last beat
Reorder buffer beats            fetch_sched     256 per port       At AR issue, as beats leave in order
Scoreboard slots                scoreboard      256 per cluster    Reserved at tile open, released at sector death
                                                                   or retirement
Open tiles                      fetch_sched     16 per cluster     At tile open, at retirement
Value staging sectors           v_unit          20 per cluster     At value run request, when the MACs finish
Weight buffer tiles             v_unit          2 per cluster      At tile start from the softmax, after accumulation
Write IDs                       writeback       15                 At AW issue, at the B response (for a failed
                                                                   completion record, when its fault record is built)
Write ID 15                     kv_append       any number         Shared by every append write, answered in order
Append packets                  kv_append       8                  At header acceptance, when the entry clears
Epoch counts                    bt_xlate        one per epoch      At lookup, at the last beat or write response
Completion ring space           cmd_proc        CQ_SIZE − 1        Checked at eligibility, one job per queue
Fault ring space                cmd_proc        FAULT_SIZE − 1     Counted, a record that finds it full is dropped
Clusters                        cmd_proc        1 or 4             At dispatch, when every unit of it is idle
=============================== =============== ================== ====================================================

Nothing waits for fault ring space, because a stalled record write would block
every queue.

======
RAMs
======

RAMs are instantiated only through the wrappers ``bsk_ram_1r1w`` and
``bsk_ram_1rw``. In synthesis the wrapper maps an array of more than 4,096
bits onto ASAP7 register-file macros with one read and one write port, and in
simulation it uses a behavioural model. It takes fakeregfile_64x64 tiles
(64 words of 64 bits), and for arrays of at most 32 words fakeregfile_32x46
tiles (32 words of 46 bits) where those give less macro area. Read data is registered, returns one cycle after the read and holds
until the next read. The RAMs that map to macros are listed in the following
table, where the last two columns give the macros of one instance in each
build.

======================= =============== =============================== ======= =======
RAM                     Instances       Words × bits                    Small   Large
======================= =============== =============================== ======= =======
Scoreboard              8 per cluster   128 × 256                       8       8
Accumulator banks       4 per cluster   8 × 1,856 (small),              41      41
                                        16 × 1,856 (large), in three
                                        RAMs of 638, 638 and 580 bits
Value staging           per cluster     256 × 512                       32      32
Weight buffer           per cluster     256 × 761 (small),              48      72
                                        384 × 761 (large), in four
                                        RAMs of 192, 192, 192 and
                                        185 bits
Beat slot table         per cluster     1,024 × 32                      16      16
Walk slot table         per cluster     1,024 × 32                      16      16
Ready runs              per cluster     256 × 19                        4       4
Threshold tile maxima   2 per cluster   16 × 264 (small),               6       12
                                        16 × 528 (large)
Reorder buffer          per read port   256 × 512                       32      32
Burst records           per read port   64 × 128                        2       2
Descriptor buffer       1               16 × 512                        12      12
Writeback beat buffer   1               64 × 512                        8       8
Append packet buffer    1               64 × 512                        8       8
======================= =============== =============================== ======= =======

The small build therefore holds 418 macros and the large build 1,664. A
scoreboard word holds the 32 scores of a slot, 31 bits each, and its 32 live
bits. Value staging holds 20 sectors of 12 beats in 240 of its words. A weight
buffer record holds a 16-bit mantissa, a 6-bit exponent and a keep bit for
each of 32 lanes, with its kind, a last-of-job flag, the token base and the
staging index. The buffer holds two tiles of records, 64 per tile in the small
build and 128 in the large build, with their tile start and end marks,
rounded up to whole rows of 128 words. A tile start record carries the
rescale factor of query q in lane q. The two slot tables of a run engine give
the scoreboard slots of every sector of the open tiles, one copy for the beat
path and one for the release walk. The descriptor buffer, the
accumulator banks and the threshold tile maxima hold 16 words or fewer and
take the 32-word tiles.

=========
Storage
=========

Every array of more than 4,096 bits in the fetch scheduler, lane array,
query loader, threshold unit, scoreboard, softmax, V unit and writeback is
listed in the following table with the way it is stored. Pipeline registers
are not listed. The sizes are per cluster for the small and the large build,
and per read port for the fetch scheduler.

======================== =================== ============ ======================================================
Array                    Bits                Storage      Reason
======================== =================== ============ ======================================================
Reorder buffer beats     131,072             RAM          One beat written and one read per cycle
Burst records            8,192               RAM          Written at AR issue and read once per
                                                          released beat. The kind, cluster, stream,
                                                          reorder base and beat count of each read
                                                          ID (1,152 bits) stay in flip-flops,
                                                          because the R channel's ID selects them in
                                                          the cycle a beat is accepted.
Scoreboard scores        262,144             RAM          One slot read and one written per cycle
Value staging            131,072             RAM          One beat written and one read per cycle
Weight buffer            194,816, 292,224    RAM          First in, first out
Writeback beat buffer    32,768 (once)       RAM          First in, first out
V unit accumulators      59,392, 118,784     RAM          One query's row, or two half rows, read and
                                                          written per cycle (see V Unit)
Accumulator forwarding   14,848              Flip-flops   Two sums per bank held until their writes reach
                                                          the RAM, read in the cycle after the compare
Query rows               12,288, 24,576      Flip-flops   Every lane reads its query's full row every cycle
Margin table             6,144, 12,288       Flip-flops   Written a query at a time for all planes, and read
                                                          a plane at a time for all queries
Value sector buffers     12,288              Flip-flops   Every cycle reads two 64-bit slices of all 12
                                                          planes at positions set by the pair
Threshold tile maxima     4,224, 8,448        RAM          One tile read and written per lower bound, and
                         (two copies)                     the oldest tile read for a commit
Threshold running maxima 4,224, 8,448        Flip-flops   Every tile index is read and written every cycle
Threshold broadcast      4,352, 8,704        Flip-flops   Every lane compares against every open tile's
                                                          threshold each cycle
======================== =================== ============ ======================================================

Outside these units, the translation cache and the fill table are
flip-flops.

=====================
Bandwidth Budget
=====================

A small-build port moves one 64-byte beat a cycle, 24.6 GB/s at 384 MHz. At
H = 128 a beat is one plane of 4 tokens, which is exactly one slot of 32 lanes
for a group of 8, so one cluster consumes one beat a cycle. At H = 64 a beat is
8 tokens, the lane array needs two cycles for it, and the key phase is bound by
the lanes. In the large build a slot holds 2 tokens for a group of 16, so each
cluster consumes half a beat a cycle and two clusters share one port.

With 200 cycles of memory latency and about 20 cycles inside the block, about
220 beats must be in flight to keep a port busy, which the 256-beat reorder
buffer covers. A read holds its ID for the latency plus its length, so 64 IDs
carry one beat a cycle only when reads average at least 220 / 63, about 3.5
beats. Plane-0 runs are whole page planes of 16 sectors, while later planes
fragment as sectors die. When IDs are scarce the scheduler prefers the longest
ready run of the oldest tile.

A sector's next plane is requested only after its current plane is scored, so
each live sector has at most one beat in flight and about 220 live sectors must
be held in the scoreboard. That sets the 256 slots. A token that survives every
plane needs 12 round trips, about 2,600 cycles, and tiles retire in order, so
up to 16 tiles are open at once and sectors that die early free their slots for
younger tiles. When no ready run is left, the lookahead setting, on by default,
lets the scheduler request plane k + 1 of a run whose plane k is still in
flight. The lane array discards that beat for pairs that plane k prunes.

Once every tile of the job has been opened, only the plane chains of the last
tiles remain, and a read ID that is not used then is lost to the key phase.
From that point a lookahead run can have a lookahead run of its own, so a
sector can be requested several planes ahead. A slot gate in front of each
cluster's lanes holds a key beat while two beats of one of its slots are still
being scored, so a slot never has more than two beats in the lane pipeline,
whatever the lookahead depth. The lanes forward a slot's score and live bits
across their whole pipeline, so the gate is no longer needed by the lanes.
Slots and runs are released only when the last run of a chain completes, so a
beat of a chain never reaches a slot that has been given to another sector.

Values are stored sector-major, so one burst fetches all 12 planes of a run of
surviving sectors rather than 12 single-beat reads per sector. With the offset
at its maximum every pair survives. A tile then needs 2,048 MAC cycles against
1,536 port cycles of keys and values, and the required 128 MACs cap port use
near 75%. The bandwidth target is therefore measured with the adaptive
threshold pruning, and the figure at the maximum offset is reported beside it.

Schedule Model
==============

The schedule model (``dv/model/sched_model.py``, ``make sched-model``) is a
closed-loop cycle model of one small-build port during a bandwidth job. Each
key beat is judged by the bit-exact pruning of the reference model with the
threshold as it stands when the beat is scored, so the plane at which a sector
dies follows the issue order. It models 64 read IDs, the 256-beat reorder
buffer, a 200-cycle memory that interleaves the beats of ready bursts at
random, 14 cycles from run selection to the AR handshake, 12 cycles from a
beat to its result at the run engine, tile opening by page as slots free up,
the ready-run pool, completion splits, dead-sector releases, retirement, the
translation cache with its next-tile read-ahead, and the V unit's value reads,
20 staging sectors and MAC pace of one kept pair a cycle. Each figure below is
the mean over three memory seeds.

The model was calibrated against the first build before it was used. The
comparison is given in the following table.

=============== ====================== ===========================
Profile         First build, make perf Model, same rules
=============== ====================== ===========================
gqa             73.5%                  73.1%
scattered       84.2%                  82.0%
=============== ====================== ===========================

The rules weighed with the model and their figures are given in the following
table, as port use with discarded lookahead beats and, after the slash,
without them. Each rule is added to oldest tile first with 256 slots and 16
open tiles unless the row says otherwise.

======================================================== ============== ============== ========
Rule                                                     gqa            scattered      Adopted
======================================================== ============== ============== ========
First build                                              73.1 / 69.5%   82.0 / 76.1%
Tail lookahead once every tile is open                   79.5 / 71.9%   89.3 / 79.9%   yes
Tail lookahead, 384 slots                                72.0%          80.0%          no
Tail lookahead, 192 slots                                78.0%          81.2%          no
Tail lookahead, 8 open tiles                             76.8%          87.9%          no
Tail lookahead, long runs and values held to 190 beats   67.1%          71.8%          no
Tail lookahead, late runs of all tiles by age            78.3%          89.9%          no
Tail lookahead, tiles open without the settle            76.7%          91.1%          no
Tail lookahead in tile age order                         76.9%          85.4%          no
Tail lookahead from two tiles before the last            79.4 / 71.3%   91.0 / 79.3%   no
Tail lookahead, ready pool of 8 runs                     81.5 / 71.3%   89.6 / 79.0%   no
Tail lookahead, oldest tile ahead from plane 4           79.9 / 71.8%   90.6 / 76.7%   no
One lookahead at a time, renewed in the tail             82.4 / 67.8%   86.5 / 74.6%   no
Deep lookahead for the whole job                         84.0 / 69.1%   92.2 / 72.4%   no
======================================================== ============== ============== ========

More slots open more tiles early, so their late planes all fall into the tail,
and the first tile retires later. The reorder-beat cap holds back plane-0 and
plane-1 runs while no short run is ready, which costs more than it gives,
because read IDs are rarely the limit in these profiles. Deep lookahead for the
whole job raises the bus figure only by discarded beats and makes the
scattered job longer. An earlier tail and a smaller ready pool do the same on
a smaller scale, because the key phase does not get shorter. Renewing a single
lookahead in the tail would keep two beats per slot without a gate, but it
adds discarded beats and lengthens both jobs. Without translation misses the tail lookahead would give
79.6% and 92.3%, so the misses cost the scattered job about three points and
the gqa job almost none.
The remaining idle cycles of the gqa job are mostly cycles with no ready run,
about 700 of 7,000, while the last tiles' chains run, then about 350 with a
full reorder buffer and 250 waiting for a translation.

Measured Figures
================

The figures measured with the adopted rule are given in the following table.
The ratio counts every read beat in the key window, as KEY_BEATS_P0 does. The
figure without discarded beats takes away the discarded lookahead beats that
the scheduler checker counts over the job. The column for the scheduler's
branch was measured before the testbench changes of the append, invalidate
and large-build work were merged. The release column is the merged design
and testbench, seed 1, and the known issues give the spread over seeds.

=============== ========== ================== ========== ========== ============== ================
Profile         make perf  Without discarded  Branch     Target     Model          First build
=============== ========== ================== ========== ========== ============== ================
gqa             77.2%      71.6% (394 beats)  78.9%      90%        79.5%          73.5%
scattered       87.6%      83.4% (300 beats)  91.9%      90%        89.3%          84.2%
offset_max      73.4%      73.4% (0 beats)    73.7%      reported   not modelled   72.8%
=============== ========== ================== ========== ========== ============== ================

=========
Timing
=========

At the slow corner a 32-bit add takes about 1.1 ns and a 16 × 16 multiply
about 1.5 ns against the 2.604 ns clock, so each stage holds about one add and
its muxing. The stage counts of the main paths are given in the following
table.

======================= ======= ===========================================================
Path                    Stages  Content
======================= ======= ===========================================================
Lane                    6       Three tree stages, accumulate, bounds, compare and write
Threshold               2       Per-query maximum of the slot's bounds, registered broadcast
exp2                    6       Subtract and clamp, scale multiply in two halves, sum of
                                the halves, shift and table, interpolation multiply, add
                                and shift
MAC                     2       Multiply, shift and accumulate
======================= ======= ===========================================================

Every timing exception has a written reason in the constraints.
