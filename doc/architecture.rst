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
client request, client skid, burst translation, burst split, read arbiter and
AR issue modules, and the translator into its lookup pipeline (bsk_xlate_lookup) and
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
own, so the wait always ends. The count of a page after the first is
formed from registered copies of the head size and the slots per sector,
and the count on the slot interface is chosen by the open state, so
neither the query port nor the free count reaches it. Ready runs wait in a
pool of 16 per cluster,
from which the oldest tile's run is taken first, and the longest one when
fewer than eight read credits are free. Each page's live sectors at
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

A read error of a query, key or value read is taken when its beat arrives
at the port. The first error beat of a burst that arrives before the job's
stop has reached the scheduler is marked, with its beat number, in flip-flops
by read ID, and the job error goes to the command processor at once. The
fault record is built when the marked beat leaves the reorder buffer, also
when the job has been stopped meanwhile, so every error beat that arrived
before the stop gets one record and a beat that arrived after it gets none. A
marked beat waits at the head of its stream while its cluster's previous
fault record has not been sent, and a cluster is idle only once its fault
records have left. Every key beat that follows an error beat in the release
order is withheld from the lanes, so a lookahead plane never arrives without
the plane below it.
A key window per read port opens at the address handshake of a job's first
key burst and closes at its last key beat. Its cycles and the beats the port
accepted in it are added to KEY_CYCLES and KEY_BEATS at each key beat, so the
counters see exactly the window the bandwidth target is defined on, as the
union of the clusters' windows in the large build. ``m_axi_rready`` is
``rst_n``, because reorder-buffer space is reserved at AR issue.

A beat takes four cycles from the head of its stream in the reorder buffer to
the stream's output queue of five entries. The entry is selected, the beat
and its burst record are read from their RAMs, the record is decoded and the
slot word looked up, and the beat is loaded. The slot table address of a
burst's first sector is kept in flip-flops by read ID beside its kind, and
the address of a key beat is registered for each stream from the selected
entry, while its record is read. The slot tables' address pins are therefore driven from registers
and not from the record RAM. The AR channel passes through a two-entry
register slice, so ``m_axi_arready`` reaches only the slice's registers.

The scheduler takes the job fields that translation uses (block-table base
and length, tenant and KV base) and the fault record's tag and queue from a
register of the job port, one cycle behind it. No path then runs from the
job port through translation to a ready output. The first burst of a job
comes many cycles after its start, so the lag is never seen.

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

The commit's M(t) and old G are loaded whenever a commit is asked for and
no bound of its tile waits in the input register, so only the commit
itself waits on a bound of that tile on the bus. G takes the new maximum a
cycle after the commit, while ``commit_done`` holds off the next one. The
selects of the commit word and the own term of the ring are decoded a cycle
ahead, and each tile index subtracts its own copy of the offset, which
follows the job context a cycle late while every threshold is still
invalid after a start.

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
cycle after the loader decides, both from registers. It is built as rows of
64 words, each row as banks of two tiles with their own address and enable
registers, and the read row is picked by a registered one-hot select. The
weight buffer is split by width into four slices and by depth into rows of
64 words, each slice and row with its own read and write pointers, so no
pointer drives the tiles of more than one row of one slice. A slot record's last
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
denominator fields that they read are registered once for every four
elements. Each element takes its midpoint product from its own copies of
the mantissa and the normalized denominator. The normalizer takes one chunk a cycle with a latency of 6 cycles,
and writeback writes full 64-byte lines.
A job has entered writeback when its first accumulator chunk is accepted.
The dispatch decides a stop from the entry that writeback reports in the same
cycle, and the stop reaches writeback a cycle later and the V unit of the
large build a cycle after that. Writeback therefore takes no chunk from a
cluster between the cycle its stop arrives and its next start, so a job
enters writeback exactly when the dispatch has not stopped it. A chunk that
meets the stop with its ready high is dropped, and the V unit's flush
discards it.
Writeback takes one job at a time and picks the next job's cluster in round
robin. The pick is made a cycle ahead from the valids of that cycle, so the
accumulator ready comes from writeback's own registers, and a cluster that
was not picked in time waits one cycle before its first chunk. Normalized lines wait in a 64-beat buffer, and the output of up to two
jobs can be queued for the write port. Output rows go out in bursts of at most
16 beats, split at every 4 KiB boundary.

Writeback arbitrates output rows and completion and fault records by burst
in round robin, and ``bsk_wr_arb`` alternates its bursts with those of the
append unit. The arbiter takes the granted address into a two-entry register
slice, so the ``m_axi_aw*`` outputs and both sources' address ready come
from registers. A four-entry queue of the sources of the addresses issued
passes the data of each burst whole and in address order. Write data leaves writeback through a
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

The translator caches 64 block-table entries in 16 slots of four entries.
A slot holds one quarter of a 16-entry line, which is the four pages of one
tile, and is tagged with its line address and quarter. Each cluster owns the
same number of slots and the append path the rest, which is 14 and 2 in the
small build and 3 for each cluster and 4 in the large build. Whole lines
could not be shared out, because the large build has five requesters and
four lines. Up to four fills are in flight. They are read through port 0,
whose reorder buffer returns them in order. A fill remembers the share that
asked for it and installs only there, so the append path never waits for
slots that a job's window holds. A lookup hits in any share. A quarter can
sit in two shares at once, and the lowest slot then answers.

Each read port has its own lookup pipeline. The first stage forms the entry
address and checks the page bound, and the second answers a hit or waits for
the fill of its line, so a miss stalls the later lookups of that port until
the fill returns. Answers go to a response register with a second register
behind it. The second stage moves on whenever the second register is empty,
so ``rsp_ready`` of the client never reaches the stages or the epoch counts.
The epoch counts also take the clients' releases through a register, which
only delays an invalidate's completion by a cycle. Both changes take the
path from the scheduler's translated burst register into the epoch counts,
the translator's worst path before placement, apart at a register.

The translator keeps the head of each cluster's job, the furthest line and
quarter that its served lookups have reached, and clears it when a job
starts or stops. Slots of a job's share from the head to the end of the next
line are kept. The others are spare, and a fill takes spare slots in turn
from the share's pointer, those not read or written since the last periodic
clear first. The used marks are cleared every 1,024 cycles. When the head
enters the second quarter of a line, the next line is requested ahead, or
the last quarter where a share holds less than two lines. The
request waits in a register per cluster until the share has a spare slot that
is not marked used, and it is dropped when the line's first quarter is cached
or being filled. Misses take the fill port before fills ahead. A fill for a
miss installs the quarters from the missed one on, except that a miss in a
line before the head's line installs only its own quarter, because the older
tiles that cause it read the rest of their line from slots that are still
cached or no longer needed.

The fetch scheduler looks each page up once, when its tile opens, and its
value bursts use the kept translations, so the lookups of a job reach the
translator in token order. A fill ahead from the second quarter then arrives
before the first lookup of its line. In the large build a share of three
slots cannot hold the quarters that such a fill would keep, so the fill
ahead waits for the last quarter. The choices were run on ``make
top-top_perf_long`` (131,072 tokens, 128 lines), and the results are given
in the following table. Fills are those that the translator checker
reports.

=================================================== ======== =========== ============
Rule                                                Fills    Misses      Port use
=================================================== ======== =========== ============
Last quarter, value bursts look up                  303      266         54.9%
Second quarter, value bursts look up                327      200         55.1%
First lookup of a line, value bursts look up        329      202         54.8%
Last quarter, value bursts use kept translations    128      113         78.2%
Second quarter, kept translations (adopted)         128      1           85.5%
=================================================== ======== =========== ============

Misses are XLATE_MISSES and port use is KEY_BEATS_P0 / KEY_CYCLES_P0. Of the
128 fills of the adopted rule, 127 are fills ahead. With value bursts looking
up, the older tiles' value lookups missed on lines that had left the share.

A job whose lookups follow token order reads each line once in the small
build. The large-build share of three slots is smaller than a line, so such
a job reads each line up to twice.

Every translation carries a one-bit epoch, and the translator counts per
epoch the lookups, fills, translated reads and append writes still
outstanding. A lookup takes its epoch and increments that epoch's count at the
edge where it enters the second stage, so no translation slips between an
epoch flip and its count. A fill is counted in its own epoch until it returns.

Only entries whose valid bit is set are marked usable when a quarter is
installed. A lookup of an invalid entry therefore misses, fills the line again
and is answered from the returning data, so an entry that the host makes valid
is seen at the next lookup without an invalidate.

The command processor passes each accepted INV_CMD write as a one-cycle start
with the range it captured at the write. The invalidate queue (bsk_xlate_inv)
keeps the commands that have not started, in order, with the first and last
line of each range formed as the command is taken. A start drops every cached
quarter whose line holds an entry of the range, marks every fill in flight
stale and flips the epoch. A fill sent or returning in that cycle counts as
old, and the drop wins over its install. The running invalidate completes in
the first cycle after the flip in which the old epoch's count is zero, and
``inv_done`` is a registered pulse one cycle later. Lookups that the flip
replayed belong to the new epoch and do not hold the completion.

The oldest waiting command starts when no invalidate runs, or in the cycle
where the running one completes, once no lookup that the last flip replayed
is still in the translator with its answer not taken, and a hold of 32 cycles
after the last such answer was taken has run out. The wait for the replayed
lookups keeps starts written faster than a fill returns from making each
replayed fill stale in turn, which would leave a job's lookups unanswered.
The hold is needed because the scheduler gives back a translation that is of
the old epoch when its run reaches AR issue, and a replayed run needs that
long to issue its read. The command processor counts the commands that have
not completed, passes at most two and reports the second as pending. Since
the running invalidate can complete while the next one is held, both can be
waiting with none running, so the queue has two places.

A stale fill installs nothing and answers no lookup, but it stays counted in
its epoch until it returns. A lookup waiting in the second stage when the
epoch flips moves its count to the current epoch and reads the cache again in
the next cycle. It is marked replayed from then until its client takes its
answer, and ``replayed`` of each pipeline holds the next invalidate's start.
Its line was dropped or is cached with the new content, so it either hits a
line installed after the flip or issues its own fill, because only fills
that are not stale can be joined. A fill read error faults only the
lookups waiting in the second stage at its return, and not one that hits the
cache in that cycle.

A ``stop`` of a cluster marks the lookups of that cluster in both stages as
removed, also when both response registers are busy. A removed lookup is answered
at once with the fault bit set and cause NONE, issues no fill and reports
nothing, so a later fill error cannot reach the next job of the cluster.
The exception is a lookup in either stage whose fill beat had reached the
read port when the stop arrived. Read port 0 passes each fill beat to the
translator as ``fill_arrive``, a cycle after the beat is taken, which is the
same cycle in which a read error is marked. Fills share one AXI ID, so they
arrive in the order of the fill table, and each arrival marks the next fill
as landed. The lookup waits for its landed fill and, if the fill returns a
fault, leaves with that cause and reports it once, although the stop has
quieted the cluster. A landed fill that returns a usable entry still answers
the stopped lookup as removed. A lookup that waits in the first stage behind
a busy second stage can see its fill return before it moves on. It then
keeps the fault and its entry, as the second stage does below, and carries
the fault or the wait into the second stage. A lookup taken in the cycle of
the stop itself is removed without the wait.
A fill that returns a fault for the second stage while both response
registers are busy would otherwise be lost, because an invalid entry is never
cached and the lookup would read the table again. The stage keeps that fault
and its entry instead, and a later stop does not remove the lookup. It leaves
with its cause and reports it once, although the stop has quieted the
cluster. A stop leaves a reported record and job error in place, and the
cluster's ``idle`` stays low until both have been sent, so the next job on
the cluster cannot start under them.

The append unit has a lookup pipeline of its own after the scheduler's ports.
It shares the fill table and the epoch counts, installs only in its own
share, fills nothing ahead and is never removed by a stop. Its faults go back in the response only, and the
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
run waits for a read credit still holds it. A run taken by AR issue raises
ARVALID in the next cycle when the channel register is free or accepted in
that cycle. Otherwise it waits in the skid entry until the channel register
is accepted, which can take any number of cycles. The table alone would
therefore let a run compared before a header reach the bus after it.

Two registered flags close that gap. The intake's hold flag holds every run.
It is set in the cycle after a header is first offered while a slot is free,
while the last beat that a packet's head dimension calls for is due, and in
the cycle after the last beat of any packet. AR issue flags a translated run
in its skid entry, and the flags of all read ports reach the intake. A
header is taken only in a cycle with the hold set, after a cycle with the
hold set and no flagged skid entry. A header after an idle stream therefore
waits two cycles, and one straight after reset or the last beat of a
well-formed packet waits none. No path runs from the stream to ARVALID, nor
from the AR channel to the stream ready.

A run is held while any registered packet is untranslated, or while its
physical sector (kv_base, ppn, sector) matches a translated packet. Comparing physical sectors catches a run that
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
lookup is replayed by a second invalidate, that no read is issued to a sector
with an accepted, unfinished append, that a fenced read returns every packet
its fence covers, and that every run, packet and invalidate can finish
without deadlock. The pipeline model follows the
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
Message model       4,411,180       No error, within the five-minute limit
Pipeline model      27,032          No error, within the five-minute limit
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
reach the command processor decides the status. The fault record of a read
error whose beat arrived before the stop is written in either case.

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
Beat slot table         per cluster     1,024 × 32, in four             16      16
                                        RAMs of 256 words
Walk slot table         per cluster     1,024 × 32, in four             16      16
                                        RAMs of 256 words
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
path and one for the release walk. Each table is split by tile into four
RAMs of four tiles, and each RAM of both tables has its own write address,
data and enable registers, so a register drives at most four macros. A read
registers its bank, which selects the read data. The descriptor buffer, the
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
Burst records            16,384              RAM          Written at AR issue and read once per
                                                          released beat. The kind, cluster, stream,
                                                          reorder base and beat count of each of the
                                                          128 records (2,304 bits) stay in
                                                          flip-flops, because the record at the head
                                                          of the R beat's ID list selects them in the
                                                          cycle a beat is accepted.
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
Threshold tile maxima    4,224, 8,448        RAM          One tile read and written per lower bound, and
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
buffer covers. A read holds a read credit for the latency plus its length,
so 64 credits carry one beat a cycle only when reads average at least
220 / 63, about 3.5 beats. Plane-0 runs are whole page planes of 16 sectors,
while later planes fragment as sectors die. When credits are scarce the scheduler prefers the
longest ready run of the oldest tile.

A sector's next plane is requested only after its current plane is scored, so
each live sector has at most one beat in flight and about 220 live sectors must
be held in the scoreboard. That sets the 256 slots. A token that survives every
plane needs 12 round trips, about 2,600 cycles, and tiles retire in order, so
up to 16 tiles are open at once and sectors that die early free their slots for
younger tiles. With the lookahead setting, on by default, the scheduler may
request plane k + 1 of a run whose plane k is still in flight. The lane array
discards that beat for pairs that plane k prunes.

A lookahead run covers exactly the sectors of its parent run and is made only
after the parent has been issued, so a sector's planes are issued in plane
order and each key stream releases them in that order. A lookahead run may
have a lookahead run of its own while its depth, the number of planes it runs
ahead of its sector's last scored plane, is below the limit for the plane it
requests. The limits by plane are given in the following table
(``LOOKAHEAD_DEPTH`` in ``bsk_fetch_pkg``).

======== === === === === === === === === === === === ===
Plane    0   1   2   3   4   5   6   7   8   9   10  11
======== === === === === === === === === === === === ===
Depth    0   1   2   0   0   1   1   1   2   2   2   2
======== === === === === === === === === === === === ===

Few sectors die before plane 3, so planes 1 and 2 are dense. Their lookahead
runs are requested ahead of the ready runs whenever the port has a free read
credit and reorder room for a full burst. Each scored slot also reports
whether it is sure, which it is when one of its live pairs has a lower bound
at or above its tile's threshold. A run whose sectors were all sure at their
last scored plane may run up to 11 planes ahead. While fewer than 16 reads are
at the memory, its lookahead is also requested ahead of the ready runs. Any
other lookahead is made only when no ready run is waiting, with the same room
on the port.

A sure sector can still die when its tile's threshold rises, so lookahead is
held to a discard budget. Lookahead past plane 2 stops while the job's
discarded lookahead beats, together with half the beats of such lookahead
still in flight, reach 4/64 of the job's scored key beats plus 32 beats.
Discards are known only when the parent run completes, so the beats in
flight stand in for the ones not yet counted. The dense lookahead of planes
1 and 2 stops only when the discarded beats reach 8/64 of the scored key
beats plus 32, which a long job with a strong threshold can reach. The
budget is an estimate and does not bound the job's final share.

The lanes forward a slot's score and live bits across their whole
pipeline, so beats of one slot may follow each other on consecutive cycles.
The slot gate in front of each cluster's lanes still holds a key beat while
two beats of one of its slots are being scored, so a slot never has more
than two beats in the lane pipeline, whatever the lookahead depth. Slots and
runs are released only when the last run of a chain completes, so a beat of
a chain never reaches a slot that has been given to another sector, and a
beat of a sector that died under a lookahead run still completes that run.
The slots carry no generation for this reason.

Values are stored sector-major, so one burst fetches all 12 planes of a run of
surviving sectors rather than 12 single-beat reads per sector. With the offset
at its maximum every pair survives. A tile then needs 2,048 MAC cycles against
1,536 port cycles of keys and values, and the required 128 MACs cap port use
near 75%. The bandwidth target is therefore measured with the adaptive
threshold pruning, and the figure at the maximum offset is reported beside it.

Fetch Window
============

Each read port passes its client requests through a skid pair per client
into the round-robin arbiter, so a client's ready comes from a register. A
request passes straight through an empty pair and takes no extra cycle. The
arbiter feeds the burst splitter and, for key and value bursts, the
translation stage. Block-table fill requests and translator responses pass
through skid pairs of their own in the same way, so the fill ready and the
response ready do not depend on the settings, the append table or AR issue.
The read-ID limit, burst cap and lookahead flag are taken from a register
at the unit's border. The active set changes only at a commit while no job
runs, so the cycle of lag falls before any key burst of the next job. The
key, value and discarded beat events of the performance counters leave
from a register, a cycle after their beats. The read beat events of the
drain counter are taken in the cycle a beat arrives, from the kind and
cluster of each AXI ID's oldest read, which are kept in registers.

The translation stage looks each page up in order. Every stream of the port
keeps the translation of each page of its open tiles, indexed by the page's
place in the tile ring (64 entries of 30 bits in flip-flops), so the later key
and value bursts of a page skip the lookup and wait in order with the
looked-up ones. Only key lookups install an entry, which holds the epoch
count of its lookup. A key lookup of a newer tile replaces the entry at its
place in the ring. An epoch flip drops every entry of the old epoch, and a
stream whose job ends, stops or fails drops all of its entries. A burst
whose entry is of an old epoch, dropped or being replaced when it reaches
its lane goes back for a lookup of its own. The value reads of a retired
tile can still use a replaced entry, so the counts of replaced and dropped
entries are gathered in an open bank. The bank closes with the burst records
then in use, and its counts are returned when all of those records have been
freed.
Further drops gather in a new open bank meanwhile, so steady replacements
never hold back a release.

Translated bursts wait at AR issue in two lanes per stream, one for key runs
and one for value runs, each with its own append hazard check. AR issue takes
block-table fills first and then alternates between direct and translated
bursts. Among the translated lanes it takes, in rotation, any lane whose
stream has reorder room for the burst, so a stream whose reorder space is
full never holds back another. The first stream of port 0 keeps four reorder
beats that only block-table fills may take. Fills still leave the reorder
buffer in that stream's order.

The memory returns the reads of one AXI ID in issue order and may interleave
those of different IDs. Each stream's key reads alternate between two AXI IDs
and its value reads take a third, while descriptor, query and block-table
reads share one more ID (IDs 0 to 3 in the small build, 0 to 6 in the large
build). A stream releases its beats in issue order, so its oldest key burst
is always at the head of one of its two key IDs and is never held behind
younger bursts of that ID. Each port keeps the reads of every AXI ID as a list of
burst records in issue order, and an R beat takes the record at the head of
its ID's list. A read takes one of the port's 64 read credits at AR issue
and returns it when its last beat arrives, and it keeps its record until
that beat leaves the reorder buffer. The port holds 128 records, so a read that has
arrived but waits for older ones in the release order holds no credit. The
run table of each cluster holds 128 runs.

Value reads of a stream hold at most 96 reorder beats, counted from the
request until each beat leaves the reorder buffer, so a tile's value reads
never fill the stream's release order ahead of its key runs. A value request
larger than that goes when no value beat is held. The count restarts with
each job, never goes below zero and is ignored once the cluster halts, so
a dropped burst cannot hold value requests back.

Each port counts the idle slots of its key windows by cause in the counters
KEY_IDLE_AR_P0 to KEY_IDLE_OTHER_P1 of the interface specification. The
causes other than the AR stall are taken from the issue stage one cycle
before the slot.

Schedule Model
==============

The schedule model (``dv/model/sched_model.py``) is a closed-loop cycle model
of one small-build port during a bandwidth job. Each key beat is judged by the
bit-exact pruning of the reference model with the threshold as it stands when
the beat is scored, so the plane at which a sector dies follows the issue
order. It models the read IDs, the reorder buffer, a 200-cycle memory that
interleaves the beats of ready bursts at random while it returns the bursts
of one AXI ID in issue order, 14 cycles from run selection to the AR
handshake, 4 cycles from a beat to its release, 12 cycles from a release to
the run's result, tile opening by page as slots free up, the ready pool,
completion splits, dead-sector releases, retirement, the translation cache
with its next-tile read-ahead, block-table fills as one-beat reads on the
port, and the V unit's value reads, 20 staging sectors, weight buffer of two
tiles and MAC pace of one kept pair a cycle. Key and value reads leave the
reorder buffer in issue orders of their own, the two streams taking turns at
one beat a cycle, and a tile retires only while the weight buffer has room
for its weights. Earlier releases of the model released both streams in one
order and did not limit the weight buffer, which gave 70.7% (gqa) and 76.7%
(scattered) with the depth table below. The profiles are the gqa and scattered jobs of the test
plan, and each figure is the mean over memory seeds 1 to 3 unless a table
says otherwise. ``make sched-model`` prints every figure of this section.

The key window runs from the AR handshake of the job's first key read to the
last key beat, and its ratio counts every beat the port carries in it. The
model charges the window's empty port cycles by the rule the read port's
counters use. An issue backlog is raised by the beat count of every read
issued on AR and lowered by one every cycle, never below zero. In a cycle of
the key window where the backlog is zero, one idle slot is charged to the
first of these causes that holds AR issue in that cycle: AR stall, every read
ID in use, reorder space, translation wait, no ready run, other. In the model
a request still on its way from the run engine to AR issue counts as no ready
run, the memory never stalls AR, and a cycle that issues a read with an empty
backlog counts as other.

Lookahead Depth
===============

The lookahead depth of plane k is the number of planes that a request for
plane k may run ahead of its sector's last scored plane, so a depth of 0
means that plane k is requested only after plane k − 1 is scored. In the
model a lookahead request is made only when no ready run is waiting and a
read ID is free. The depth table was chosen with
``sched_model.py --search 64/256`` among 45 tables, as the one with the
highest ratio on the worse of the two profiles whose discarded beats stay
under 5% of the job's key beats on every seed. It is given in the following
table.

======== === === === === === === === === === === === ===
Plane    0   1   2   3   4   5   6   7   8   9   10  11
======== === === === === === === === === === === === ===
Depth    0   0   0   0   0   1   1   1   2   2   2   2
======== === === === === === === === === === === === ===

Lookahead from plane 4, or a depth of 2 or more from plane 5, discards 6 to
25% of the scattered job's key beats. Lookahead of depth 1 from plane 2
discards 7% (gqa) and 9% (scattered).

Beat Classes
============

The beats of the model's key window with the depth table above are given by
class in the following table, as means over the seeds. Query rows (32 beats)
and the descriptor (2 beats) are read before the first key read in the model,
so none fall in its window.

=========== ======== ======== ========= ======= ====== ====== ============ ======
Profile     Window   Scored   Discarded Value   Fill   Query  Descriptor   Cycles
=========== ======== ======== ========= ======= ====== ====== ============ ======
gqa         64/256   4,331    64        804     3      0      0            7,203
gqa         96/384   4,337    85        804     3      0      0            7,911
gqa         128/512  4,334    91        797     3      0      0            7,889
scattered   64/256   5,115    226       892     3      0      0            7,951
scattered   96/384   5,110    240       864     3      0      0            8,285
scattered   128/512  5,110    240       864     3      0      0            8,332
=========== ======== ======== ========= ======= ====== ====== ============ ======

Upper Bound
===========

The bound holds for any scheduler under the block's fixed limits that sees
the same death planes as one run of the model and keeps the depth table
above. The window can carry at most B beats, the scored key beats of that
run, the discarded beats allowed by the 5% rule (or the run's own, if more),
every value beat of the job except the last tile's, its fills, query rows and
descriptor. The last tile retires only after every key beat of the job has
arrived, and its value beats follow at least 254 cycles later, so none of them
can fall in the window. Each limit
below is a length that no such window can be shorter than, and the ratio is
at most B over the largest of them. B over each limit never falls as B
grows, so counting beats that a real window would not carry keeps the bound
valid.

- Port. The first beat arrives no earlier than 200 cycles after the first key
  AR, and the port carries one beat a cycle, so the window lasts at least
  B + 200 cycles.
- Read IDs. A read holds its ID for at least the 200-cycle latency plus its
  beats. The fewest reads are one per run of adjacent live sectors of a page
  plane, one per 16 beats of each 4 KiB piece of a run of adjacent kept value
  sectors, and one per fill, so the window lasts at least
  (200 × reads + B) / IDs.
- Reorder space. Each beat holds a reorder entry from AR issue for at least
  200 cycles, so the window lasts at least 200 × B / reorder beats.
- Chain. A sector's plane k can go to AR once plane k − d − 1 is scored,
  where d is the plane's depth. A round trip takes 200 cycles of memory and
  the block's own 4 cycles to release, 12 cycles to the run result and 14
  cycles back to AR, as the model has them. A tile opens
  once the older tiles' sectors beyond the free slots have released theirs.
  Those sectors held a slot for at least their own chain, and their beats
  used the port, so the opening is no earlier than the larger of their
  shortest chain times summed over the slots and their fewest beats plus
  200 cycles. The window then lasts at least the latest opening plus its
  tile's deepest chain.
- Tail. After a tile opens, all key beats of it and of the younger tiles
  still cross the port, which sets a second limit from the same openings.

The limits and the bound are given in the following table, in cycles, for
the seed with the highest bound.

=========== ======== ====== ====== ====== ====== ======== ====== ====== ======
Profile     Window   B      Reads  Port   IDs    Reorder  Chain  Tail   Bound
=========== ======== ====== ====== ====== ====== ======== ====== ====== ======
gqa         64/256   5,462  1,093  5,662  3,501  4,267    4,327  4,546  96.5%
gqa         96/384   5,467  1,093  5,667  2,334  2,847    4,330  4,551  96.5%
gqa         128/512  5,464  1,094  5,664  1,752  2,134    4,327  4,548  96.5%
scattered   64/256   6,370  1,023  6,570  3,296  4,977    5,034  5,329  97.0%
scattered   96/384   6,364  1,018  6,564  2,187  3,315    5,032  5,324  97.0%
scattered   128/512  6,364  1,018  6,564  1,640  2,486    5,032  5,324  97.0%
=========== ======== ====== ====== ====== ====== ======== ====== ====== ======

The port limit binds in every case, so the fixed limits leave room for 90% at
64 IDs and 256 reorder beats. The bound takes its death planes from the
model, and a scheduler with stronger thresholds in flight would fetch fewer
key beats, which the bound does not cover. Leaving out the last tile's values
lowers B by 12 beats (gqa) and 72 beats (scattered) and leaves the bound
unchanged to one decimal. The slots already enter through the chain limit,
which stays 1,300 to 1,500 cycles below the port limit, so they cannot tighten
the bound further.

Read Window
===========

The model's own figures with the depth table are given in the following
table, as the ratio with and without discarded beats, the discarded beats
over the job's key beats, and the idle slots by cause.

=========== ======== ======== ========= ========== ===========================
Profile     Window   Ratio    Without   Discarded  Idle slots, ar/ids/rob/
                              discarded            xlate/norun/other
=========== ======== ======== ========= ========== ===========================
gqa         64/256   72.2%    71.3%     1.5%       0/75/114/0/1787/368
gqa         96/384   66.1%    65.0%     1.9%       0/0/123/0/2515/312
gqa         128/512  66.2%    65.1%     2.0%       0/0/0/0/2637/333
scattered   64/256   78.4%    75.6%     4.2%       0/23/106/0/1530/275
scattered   96/384   75.0%    72.1%     4.5%       0/0/36/0/1948/280
scattered   128/512  74.6%    71.7%     4.5%       0/0/0/0/2031/270
=========== ======== ======== ========= ========== ===========================

With the depth table alone no window up to 128 IDs and 512 reorder beats
reaches 92% on either profile, and the larger windows give lower figures,
for the reason given in the next section. The read master keeps 64 IDs and
256 reorder beats. Most idle slots have no ready run, so the miss lies in the
scheduler's run supply and not in the window. Of the gqa job's 1,787 such
slots at 64/256, 705 fall while the next tile waits for scoreboard slots and
the rest after the last tile has opened. At 128/512 the first part grows to
1,452.

Scheduling Policies
===================

The scheduler that the model supports keeps the oldest tile first as its main
issue order and adds the rules below. Key reads alternate between two AXI read
IDs and value reads take a third, so the memory returns the reads of each ID
in issue order, as AXI4 requires, and a stream of the reorder buffer never
waits for a younger burst to complete before it can release an older one. A
read ID is free again at its last beat. The run table holds 128 runs. Planes
1 and 2 of a run are requested ahead of ready runs while plane 0 is in flight.

Each scored slot reports two bits besides its live bit. A slot is sure when
one of its live pairs has a lower bound at or above its tile's threshold, and
likely when one of them reaches the threshold a quarter of the way from its
lower to its upper bound. A sure sector can still die when its tile's
threshold rises, so its lookahead can still be discarded. A run whose sectors
are all sure may run ahead to plane 11, a run whose sectors are all likely
two planes ahead, and every other run keeps the depth table 0, 1, 2, 0, 0, 1,
1, 1, 2, 2, 2, 2 by plane. Sure lookahead goes before ready runs while fewer
than 16 read IDs are in use, and any other lookahead past plane 2 is made
only when no run is ready. Once the last tile is open, its runs may run two
planes ahead. Lookahead past plane 2 for runs that are not sure stops while
the discarded beats, with half the beats of such lookahead still in flight,
reach 3/64 of the key beats scored so far plus 32. Value reads may hold at
most 96 reorder beats and are requested only while no key run is ready,
unless the weight buffer is full, and the weight buffer holds four tiles.

The rules were added one at a time, and ``make sched-model`` prints the
figures of every step with the steps above it. They are given in the
following table, where G1 to G3 are the gqa job's ratio with memory seeds 1 to
3, S1 to S3 the scattered job's, and GD and SD the largest share of the job's
key beats discarded over the three seeds. The first row is the present rule
in the model before its two release orders and weight buffer limit.

=============== ========================================= ===== ===== ===== ===== ===== ===== ===== =====
Step            Rule added                                G1    G2    G3    GD    S1    S2    S3    SD
=============== ========================================= ===== ===== ===== ===== ===== ===== ===== =====
single_order    Present rule, one release order           72.1% 70.3% 69.8% 1.5%  76.0% 76.9% 77.2% 4.3%
depth_table     Present rule, two release orders          72.4% 72.7% 71.6% 1.5%  77.9% 78.7% 78.7% 4.2%
axi_order       Key reads on two AXI IDs, values on one   77.1% 76.7% 76.9% 1.5%  84.5% 85.3% 84.6% 4.2%
id_at_last      Read ID free at its last beat             76.7% 77.7% 77.8% 1.6%  84.7% 85.4% 84.7% 4.2%
run_table       128 runs in the run table                 81.1% 80.6% 81.9% 2.3%  85.4% 85.0% 85.6% 4.2%
dense_ahead     Planes 1 and 2 ahead of ready runs        83.8% 86.0% 85.4% 1.7%  88.4% 88.8% 90.3% 4.0%
sure_ahead      Sure runs ahead to plane 11               88.9% 88.6% 88.5% 2.4%  90.3% 91.3% 91.2% 4.6%
likely_ahead    Likely runs two planes ahead (at 0.25)    88.8% 88.5% 88.5% 2.4%  92.3% 91.9% 92.2% 3.2%
value_cap       Value reads hold 96 reorder beats         88.7% 90.2% 89.1% 2.2%  91.4% 92.0% 91.4% 3.1%
sure_first      Sure lookahead first below 16 IDs         90.4% 90.2% 90.3% 2.4%  91.8% 91.6% 91.4% 3.2%
last_tile       Last tile two planes ahead                91.6% 90.9% 91.4% 3.4%  92.9% 92.4% 92.9% 4.6%
value_fill      Value reads only with no key run ready    91.6% 90.9% 91.1% 3.4%  93.1% 90.7% 92.4% 5.2%
weights_4       Weight buffer of four tiles               92.2% 92.5% 92.2% 3.4%  92.9% 92.5% 93.9% 5.2%
budget          Lookahead past plane 2 held to 3/64       92.2% 92.5% 92.2% 3.4%  93.1% 92.9% 92.9% 4.4%
=============== ========================================= ===== ===== ===== ===== ===== ===== ===== =====

With every rule the worst run is at 92.2% (gqa, seeds 1 and 3), and at most
4.4% of the scattered job's key beats are discarded, so the model reaches 90%
with two points to spare on both profiles and all three seeds at 64 IDs and
256 reorder beats. The margin is thin, as the variants below show. Without
the budget the scattered job discards 5.2% of its key beats, and those beats
are part of its ratio. A likely point at 0.29 of the bound range, or the last
tile's lookahead kept to sectors above 0.85 of it, brings one scattered run
under 92%. The budget is a running estimate and does not bound the job's
share, which reaches 5.2% with a likely point at 0.20.

The RTL builds the AXI order, the read credit freed at the last beat, the run
table of 128 runs, the dense lookahead of planes 1 and 2, the sure lookahead
to plane 11 with sure lookahead first below 16 reads, and the value cap of
96 beats, as the fetch window and the lookahead depth above describe. Its
budget differs from the model's, because it stops lookahead past plane 2,
sure or not, at 4/64 of the scored key beats and dense lookahead at 8/64. The RTL has no
likely bit, no last-tile depth, no value reads held back for ready key runs
and a weight buffer of two tiles. Its key and value reads share one release
order per stream. The model row ``rtl`` of ``make sched-model`` runs this
set of rules.

The following table gives the figures when one rule of the last step is
changed, and the last step at larger windows and slot counts.

=============== ========================================= ===== ===== ===== ===== ===== ===== ===== =====
Variant         Change                                    G1    G2    G3    GD    S1    S2    S3    SD
=============== ========================================= ===== ===== ===== ===== ===== ===== ===== =====
no_budget_27    No budget, likely at 0.27                 92.2% 92.5% 92.2% 3.4%  93.3% 93.0% 93.3% 4.9%
likely_20       Likely at 0.20 of the bound range         92.2% 92.1% 92.0% 3.4%  92.7% 93.0% 92.3% 5.2%
likely_29       Likely at 0.29 of the bound range         92.2% 92.3% 92.0% 3.4%  91.9% 92.6% 92.4% 4.7%
last_floor      Last tile ahead only above the 0.85 point 92.5% 92.5% 92.2% 3.3%  92.0% 91.8% 92.1% 3.1%
last_tile_3     Last tile three planes ahead              93.5% 93.2% 92.6% 4.4%  93.4% 91.9% 93.1% 4.5%
sure_first_64   Sure lookahead first at any ID count      87.8% 86.8% 85.5% 3.6%  89.6% 90.6% 91.1% 4.6%
sure_quota_16   Also while under 16 sure reads in flight  87.4% 90.2% 88.5% 3.7%  91.9% 92.1% 92.4% 3.9%
youngest_first  Youngest tile first after the last page   91.8% 92.4% 92.6% 3.5%  92.5% 92.5% 93.2% 4.7%
oldest_first    Oldest tile ahead of younger from plane 3 89.5% 89.8% 90.9% 4.7%  92.7% 93.3% 92.0% 5.2%
sure_split      Sure sectors in runs of their own         88.4% 85.1% 88.5% 2.9%  93.1% 91.7% 92.0% 3.7%
key_ids_1       Key reads on one AXI ID                   90.2% 91.4% 91.3% 3.3%  92.7% 92.7% 92.7% 5.0%
run_table_64    64 runs in the run table                  85.7% 86.0% 86.1% 3.6%  91.9% 91.4% 91.5% 3.9%
weights_2       Weight buffer of two tiles                91.6% 90.9% 91.1% 3.4%  92.5% 93.0% 91.4% 4.8%
window_96       96 IDs and 384 reorder beats              91.6% 91.3% 91.4% 3.8%  93.5% 94.0% 93.8% 4.9%
window_128      128 IDs and 512 reorder beats             89.0% 88.8% 89.6% 4.9%  93.7% 91.7% 93.9% 4.7%
slots_384       384 scoreboard slots                      83.4% 77.7% 80.3% 2.0%  87.4% 88.1% 89.0% 2.1%
slots_512       512 scoreboard slots                      82.8% 83.0% 85.1% 1.6%  87.5% 87.4% 87.3% 0.1%
=============== ========================================= ===== ===== ===== ===== ===== ===== ===== =====

Sure lookahead ahead of every ready run, or with a quota of its own, takes
read IDs that the dense runs of younger tiles need, so tiles open later and
the gqa figure falls. Splitting sure sectors from their neighbours adds reads
where read IDs are already short. Near the end of the window the survivors'
late planes are one-beat reads that take most read IDs, so the tail is bound
by the read IDs rather than by the port. With every rule the idle slots that
remain are mostly without a ready run in the gqa job (267 of 432 on average)
and with every read ID in use in the scattered job (216 of 480).

The larger windows gave lower figures because the memory interleaves the
bursts of different IDs at random while each stream of the reorder buffer
releases in issue order. A beat therefore waits until every older burst of
its stream has completed, and with more reads in flight the oldest one
completes later, which lengthens every plane's round trip and holds the
slots longer. In the earlier model a value burst also held back the key
beats behind it. With key reads on two AXI IDs the present rule gives 77.7%,
78.1% and 77.9% (gqa) at 128 IDs and 512 reorder beats against 77.1%, 76.7%
and 76.9% at 64 and 256, so the window no longer lowers the figure. More
slots still lower it for the gqa job. At 384 slots the present rule with two
key IDs gives 74.1%, 74.6% and 73.3% (gqa) and 86.6%, 87.2% and 86.3%
(scattered). The extra tiles open ahead of the translation read-ahead, so AR
issue waits for block-table fills, which take 277 idle slots of the gqa job
against none at 256 slots. With every rule the extra tiles' one-beat reads
also fill the read IDs, which take 516 idle slots of the gqa job at 384
slots. This follows from the
translation cache and the read IDs and is not a fault of the model. The
rules were tuned at 64 IDs and 256 reorder beats. At 128 IDs and 512 beats
the gqa job falls to 88.8% to 89.6%, with 575 idle slots on average without
a ready run against 267.

Every rule is a choice among a few candidates per cycle or a counter compare,
so a pipelined scheduler at 2.6 ns can make it without searching a RAM. The
RTL cost of each rule is given in the following table, per read port or per
cluster as the unit is built.

=============================== ================================================================
Rule                            RTL cost
=============================== ================================================================
Key reads on two AXI IDs        ARID from the stream and a toggle. Several reads share an ID, so
                                the R channel takes a beat's read record from the head of its
                                ID's queue instead of indexing by ID. The 64 records stay, in
                                one queue per ID in use with its pointers.
Read ID free at its last beat   None beyond the record queues. The credit table returns a read
                                ID at its last beat, while the model freed it only as the beat
                                left the reorder buffer before this step.
128 runs in the run table       The run table and its completion counts double, and run tags
                                grow to 7 bits. The lookahead search covers 128 entries.
Planes 1 and 2 ahead            A second lookahead candidate, chosen by a priority encoder over
                                the run table's eligible entries.
Sure and likely bits            In the threshold unit, per query, the slot's largest lower bound
                                is compared with the threshold and with the threshold less a
                                quarter of the query's bound range at the plane, which is the
                                difference of its two margin-table terms. This takes 16
                                comparators and 16 subtractors per cluster. Each slot result and
                                each run record carry 2 more bits.
Lookahead depth by grade        The depth limit of each run-table entry is looked up from its
                                grade, plane and last-tile flag.
Sure lookahead first            A third priority encoder over sure entries, enabled by a compare
                                of the read ID count with 16.
Last tile two planes ahead      One last-tile bit per run record.
Discard budget                  Counts of scored key beats, discarded beats and speculative
                                beats in flight, and a shift-add compare each cycle.
Value reads hold 96 beats       A 9-bit count of value beats requested and not yet released.
Value reads with no key run     The V unit's request is gated by the ready pool's empty flag
                                and the weight buffer's full flag.
Weight buffer of four tiles     The weight buffer grows to 512 words of 761 bits in the small
                                build, 24 more register-file macros per cluster.
=============================== ================================================================

Measured Figures
================

The figures of the bandwidth cases with the fetch window as built are given
in the following table (``make perf`` on commit 89d63ea). Each profile runs
16 draws of its data, and the two profiles of the test plan run each draw
with bursts returned in issue order and in random order across read IDs.
The ratio counts every read beat in the key window, as KEY_BEATS_P0 does,
and the discarded fraction is taken over the window's beats.

=============== ======== ======= ======= ======= =========== ============
Profile         Order    Lowest  Median  Highest Under 90%   Discarded
=============== ======== ======= ======= ======= =========== ============
gqa             issue    79.0%   88.3%   93.5%   12 of 16    up to 7.3%
gqa             random   78.5%   87.8%   92.1%   12 of 16    up to 7.4%
scattered       issue    69.3%   92.1%   96.9%   2 of 16     up to 3.6%
scattered       random   63.2%   91.8%   95.8%   2 of 16     up to 3.6%
shift_one       issue    94.4%   95.6%   96.6%   0 of 16     up to 4.0%
shift_eight     issue    85.7%   92.7%   97.2%   5 of 16     up to 5.0%
=============== ======== ======= ======= ======= =========== ============

The fetch window therefore misses the 90% target on many draws. The draws
that miss spend their idle slots mostly on "no ready run" and translation.
The tables below are from the earlier runs of three draws, one for each
memory seed, with the data of draw 1.

The rules were
measured one at a time on the single cases (``make top-top_perf_gqa`` and
``make top-top_perf_scattered``), each with the ones before it, as given in
the following table for seeds 1 to 3.

=========================== ===================== =====================
Rule added                  gqa                   scattered
=========================== ===================== =====================
AXI order                   76.3%, 77.2%, 77.4%   84.7%, 84.3%, 84.5%
128 runs, dense lookahead   83.4%, 84.4%, 84.1%   88.0%, 88.0%, 88.2%
Read credit to last beat    86.6%, 84.9%, 86.5%   90.8%, 89.4%, 90.8%
Sure lookahead to plane 11  90.1%, 88.4%, 89.6%   91.9%, 92.1%, 92.0%
Sure lookahead first        88.3%, 89.2%, 89.2%   91.4%, 92.2%, 91.5%
Value cap and budget        91.6%, 91.9%, 91.1%   90.5%, 90.4%, 90.3%
=========================== ===================== =====================

Without the budget the sure lookahead discarded 7.1% to 7.3% of the
scattered job's key beats. A budget of 3/64 gave 90.6%, 90.4% and 89.6%
(gqa) and 91.4% on every scattered seed. A budget of 2/64 on the sure
lookahead alone gave 89.9% to 90.5% on both jobs. A value cap of 160 beats
gave 89.8%, 89.0% and 88.5% (gqa).
Runs of the last tile two planes ahead left the gqa job unchanged and
raised the scattered job's discarded beats to 8.6%, so that rule was left
out.

The idle slots of the earlier seed 1 runs are given in the following table,
by the counters KEY_IDLE_AR_P0 to KEY_IDLE_OTHER_P0.

================== ======= ====== ====== ====== ====== ====== ======
Profile            Window  AR     IDs    ROB    Xlate  No run Other
================== ======= ====== ====== ====== ====== ====== ======
gqa                5,665   0      60     0      144    137    38
scattered          6,410   0      100    0      212    162    49
offset_max         38,432  0      0      4      1,000  15,550 407
================== ======= ====== ====== ====== ====== ====== ======

The translation stage counts as a wait every burst on its way through the
stage, so most of its slots are the stage's own latency. The offset-maximum
job gives 65.7% (commit 89d63ea). Its every pair survives, its value reads
are bound by the MACs, and the value cap holds them to 96 beats in flight,
which is below the MACs' pace at 200 cycles of latency. In the large build
(``top_perf_ports_large``) the ports carry 71.6% of their key windows, and
a 131,072-token job (``top_perf_long``) 86.8%, with 11.6% of its key beats
discarded.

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
