..
   ============================================================================
   interface.rst : Bisoke-ATTN interface datasheet
   ============================================================================

#####################################
Bisoke-ATTN Interface Specification
#####################################

.. sectnum::
   :suffix: .

.. contents:: Contents
   :depth: 2
   :local:

==========
Design
==========

Bisoke-ATTN computes decode-phase attention for one KV head and a group of
query rows that share it. Keys and values are INT12 and are stored in 64-token
pages as bit-planes. The block streams the key planes of every page most
significant first and accumulates each query's partial dot product exactly.
After each plane it drops every (query, token) pair whose upper bound falls
below an adaptive threshold, the running maximum lower bound minus an offset
supplied by software. A key sector is read only while some query still holds a
live token in it, and a value sector is read only when one of its tokens has
survived every key plane. Survivors pass through an online base-2 softmax and
a value multiply-accumulate array, and each query row is written to memory as
BF16. The algorithm follows "Bit-Serial Enable Stage Fusion (BESF)", sections
2, 3 and 5, with two's complement keys and a margin taken from each query's
positive and negative element sums.

Work reaches the block as descriptors in eight submission rings in host
memory. A completion record is written to the queue's completion ring for
every job. The host controls the block through a 32-bit AXI4-Lite register
slave and one interrupt line. Key, value, query and block-table data are read
through one or two AXI4 512-bit read masters, and output rows, records and
appended rows are written through one AXI4 512-bit write master. New key and
value rows arrive on a 512-bit AXI4-Stream slave and are written into their
pages by the block.

The block has one clock, specified at 384 MHz (2.604 ns), and one synchronous
active-low reset.


========================
Builds and Parameters
========================

Exactly two builds are released. They are selected by the top-level parameter
``BUILD`` of ``bsk_attn_top``, and any other value stops elaboration with an
error. The sizes of the two builds are given in the following table.

=============================== =============== ===============
Parameter                       Small build     Large build
=============================== =============== ===============
``BUILD``                       0               1
Query group, GROUP              8               16
Lane clusters                   1               4
Lanes per cluster               32              32
Tokens per scoreboard slot      4               2
Value MACs per cluster          128             128
AXI4 read ports, P              1               2
Jobs in flight                  1               4
=============================== =============== ===============

Head dimension H is 64 or 128, chosen per job. A context holds 1 to 131,072
tokens. In the large build, cluster c reads through read port (c mod 2).

=======
Ports
=======

Port List
=========

All top-level ports are flat. Signals of the read master are packed arrays
indexed by port, ``[P-1:0]``, so that a width written as [P][64] is
``[P-1:0][63:0]``. The ports of both builds are listed in the following table.

======================= ===== ========== ========== =====================================================
Port                    Dir   Small      Large      Description
======================= ===== ========== ========== =====================================================
``clk``                 in    1          1          Clock
``rst_n``               in    1          1          Synchronous reset, active low
``s_axil_awvalid``      in    1          1          Register write address valid
``s_axil_awready``      out   1          1          Register write address ready
``s_axil_awaddr``       in    12         12         Byte address in a 4 KiB space
``s_axil_awprot``       in    3          3          Ignored
``s_axil_wvalid``       in    1          1          Register write data valid
``s_axil_wready``       out   1          1          Register write data ready
``s_axil_wdata``        in    32         32         Write data
``s_axil_wstrb``        in    4          4          Byte strobes
``s_axil_bvalid``       out   1          1          Write response valid
``s_axil_bready``       in    1          1          Write response ready
``s_axil_bresp``        out   2          2          OKAY, or SLVERR for an unmapped address
``s_axil_arvalid``      in    1          1          Register read address valid
``s_axil_arready``      out   1          1          Register read address ready
``s_axil_araddr``       in    12         12         Byte address
``s_axil_arprot``       in    3          3          Ignored
``s_axil_rvalid``       out   1          1          Read data valid
``s_axil_rready``       in    1          1          Read data ready
``s_axil_rdata``        out   32         32         Read data
``s_axil_rresp``        out   2          2          OKAY, or SLVERR for an unmapped address
``m_axi_arvalid``       out   [1]        [2]        Read address valid
``m_axi_arready``       in    [1]        [2]        Read address ready
``m_axi_arid``          out   [1][6]     [2][6]     Read ID, 0 to 3 or 0 to 6 (see Bus Rules)
``m_axi_araddr``        out   [1][64]    [2][64]    Byte address, 64-byte aligned
``m_axi_arlen``         out   [1][8]     [2][8]     Beats minus one, at most 15
``m_axi_arsize``        out   [1][3]     [2][3]     Always 6 (64 bytes)
``m_axi_arburst``       out   [1][2]     [2][2]     Always INCR
``m_axi_arcache``       out   [1][4]     [2][4]     Always 4'b0011
``m_axi_arprot``        out   [1][3]     [2][3]     Always 3'b000
``m_axi_rvalid``        in    [1]        [2]        Read data valid
``m_axi_rready``        out   [1]        [2]        High whenever the block is out of reset
``m_axi_rid``           in    [1][6]     [2][6]     Read data ID
``m_axi_rdata``         in    [1][512]   [2][512]   Read data
``m_axi_rresp``         in    [1][2]     [2][2]     Read response
``m_axi_rlast``         in    [1]        [2]        Last beat of a burst
``m_axi_awvalid``       out   1          1          Write address valid
``m_axi_awready``       in    1          1          Write address ready
``m_axi_awid``          out   4          4          Write ID, 16 IDs
``m_axi_awaddr``        out   64         64         Byte address, 64-byte aligned except records
``m_axi_awlen``         out   8          8          Beats minus one, at most 15
``m_axi_awsize``        out   3          3          Always 6 (64 bytes)
``m_axi_awburst``       out   2          2          Always INCR
``m_axi_awcache``       out   4          4          Always 4'b0011
``m_axi_awprot``        out   3          3          Always 3'b000
``m_axi_wvalid``        out   1          1          Write data valid
``m_axi_wready``        in    1          1          Write data ready
``m_axi_wdata``         out   512        512        Write data
``m_axi_wstrb``         out   64         64         Byte strobes
``m_axi_wlast``         out   1          1          Last beat of a burst
``m_axi_bvalid``        in    1          1          Write response valid
``m_axi_bready``        out   1          1          Write response ready
``m_axi_bid``           in    4          4          Write response ID
``m_axi_bresp``         in    2          2          Write response
``s_axis_tvalid``       in    1          1          Append stream valid
``s_axis_tready``       out   1          1          Append stream ready
``s_axis_tdata``        in    512        512        Append stream data
``s_axis_tlast``        in    1          1          Last beat of an append packet
``irq``                 out   1          1          Interrupt, level, active high
======================= ===== ========== ========== =====================================================

Bus Rules
=========

The register slave serves one write and one read at a time. Write address and
write data may arrive in either order or together, and the write takes effect
in the cycle in which its response is first offered. The next write address or
data is not accepted until the response has been taken. Address bits [1:0] are
ignored. A write with ``s_axil_wstrb`` other than
4'hF changes only the strobed bytes of the register. For a write-one-to-clear
or command field an unstrobed byte counts as zeros.

The read masters issue INCR bursts of 64-byte beats, 1 to 16 beats long, and no
burst crosses a 4 KiB boundary. A port has up to 64 reads outstanding and
issues several of them on one ID. The memory must return the reads of one ID
in issue order, as AXI4 requires, while read data of different IDs may return
in any order and may be interleaved. The IDs are given in the following
table, where a stream is the traffic of one cluster on its port.
``m_axi_rready`` stays high, because reorder-buffer space is reserved when a
read is issued.

================================= ============== ==============
Reads                             Small build    Large build
================================= ============== ==============
Key reads of stream s, in turn    0 and 1        3s and 3s + 1
Value reads of stream s           2              3s + 2
Descriptor, query and fill reads  3              6
================================= ============== ==============

In the large build, stream s of port p carries cluster 2s + p. Every port
reads the same memory, and which port carries a descriptor read or a
block-table fill is free.

The write master issues INCR bursts of 1 to 16 beats that never cross a 4 KiB
boundary. Output rows are written with every strobe set. A completion or fault
record is one beat at the record's own 32-byte aligned address. Its data lies
in the byte lanes from that address to the end of the 64-byte line, as AXI4
places an unaligned start, and only the record's 32 bytes are strobed. An
append write strobes only the bytes of its token. Write data follows the
addresses in address order and the data of two bursts is never interleaved.
Write responses of different IDs may return in any order.

Output rows and records use write IDs 0 to 14. Every append write uses ID 15,
so the memory system keeps append writes in issue order and returns their
responses in that order, as AXI4 requires for one ID. The block relies on this
order for two packets that write the same sector.

``m_axi_bready`` is high whenever the block is out of reset, except while
the APPEND_WRITE record of a failed append write waits to be passed on. The
command processor takes such a record within a few cycles, because its buffer
holds four records and drops further ones as for a full ring.
``m_axi_bready`` does not depend on ``m_axi_bid``.

A response of OKAY or EXOKAY is a success. SLVERR and DECERR are errors, with
the actions given in the section on errors.

Outstanding Limits
==================

The following table gives the limits of the block. Limits that are settings
can be lowered by the host but never raised above the value shown.

=================================== ============== =============================================
Resource                            Limit          Note
=================================== ============== =============================================
Reads outstanding per read port     64             AR to last beat, lowered by ``ACT_RDLIMIT``
Reorder buffer per read port        256 beats      Reserved at read issue
Read burst length                   16 beats       Key bursts are lowered by ``ACT_BURSTCAP``
Write IDs                           16             Responses may return in any order
Write burst length                  16 beats
Jobs in flight per queue            1              Including a job parked on its append fence
Jobs in flight per cluster          1
Open tiles per cluster              16             Each 256 tokens
Scoreboard slots per cluster        256
Append packets in flight            8              The stream is backpressured when full
Invalidate commands                 2              Accepted and not yet completed
=================================== ============== =============================================

=================
Memory Formats
=================

All structures are little-endian. Bit b of a 64-byte beat is bit (b mod 8) of
byte b / 8. Addresses are byte addresses.

Pages and Sectors
=================

A page holds 64 tokens of one KV head, keys in its first half and values in
its second. A page is 192 × H bytes, which is 24 KiB at H = 128 and 12 KiB at
H = 64. A page is stored as 64-byte sectors. A sector holds one bit-plane of
tps = 512 / H tokens, so 4 tokens at H = 128 and 8 at H = 64, and a page plane
has spp = 64 / tps sectors (16 or 8).

Token t of a page lies in sector t / tps at position u = t mod tps. Element h
of that token is bit u × H + h of the sector. Plane k, for k from 0 to 11,
holds bit 11 − k of each element's 12-bit two's complement value, so plane 0
is the sign plane and carries negative weight.

Token j of a sequence lies in logical page j / 64 at page token j mod 64. The
block-table entry of the logical page gives the physical page number ppn. The
addresses of key plane k and value plane k of sector s are:

.. code-block:: text

   key   = kv_base + ppn * 192 * H + k * 8 * H + s * 64
   value = kv_base + ppn * 192 * H + 96 * H + s * 768 + k * 64

Keys are therefore plane-major, so that adjacent sectors of one plane are
contiguous, and values are sector-major, so that the 12 planes of one value
sector are 768 contiguous bytes. ``kv_base`` must be 4 KiB aligned.

Query and Output Rows
=====================

Query row i, for i below group_size, starts at q_base + i × 2H. Element h is a
16-bit little-endian container at byte 2h of the row. Its bits [11:0] hold the
INT12 value and bits [15:12] are ignored. The rows of a group are contiguous.

Output row i starts at out_base + i × 2H and holds BF16 element h at byte 2h.
Only rows 0 to group_size − 1 are written. Rows are written as full 64-byte
lines (every strobe set), in bursts split at 4 KiB. ``q_base`` and
``out_base`` must be 64-byte aligned.

Block-Table Entry
=================

The block table of a sequence is an array of 32-bit entries indexed by logical
page, and the entry of logical page p is at bt_base + 4p. ``bt_base`` must be
64-byte aligned. A fill reads the aligned 64-byte line that holds 16 entries.
The block caches 64 entries, as section "Translation Cache" describes.
The fields of an entry are given in the following table.

======= =========== ===================================================
Bits    Field       Meaning
======= =========== ===================================================
22:0    ppn         Physical page number
30:23   tenant      Owner, compared with the job's tenant
31      valid       Entry holds a page
======= =========== ===================================================

Descriptor
==========

A descriptor is 128 bytes at sq_base + 128 × index, where index is its position
in the submission ring. It is read as two beats. Its fields are given in the
following table. Reserved bits are ignored.

=========== ======= =================== ===================================================
Byte        Bits    Field               Meaning
=========== ======= =================== ===================================================
0x00        31:0    tag                 Copied into the completion and fault records
0x04        7:0     head_dim            H, 64 or 128
0x04        15:8    group_size          Query rows, 1 to GROUP
0x04        16      append_fence_en     Wait for ``append_fence`` appended packets
0x04        31:17   reserved
0x08        31:0    context_length      Tokens, 1 to 131,072
0x0C        7:0     tenant              Compared with every block-table entry used
0x0C        31:8    reserved
0x10        31:0    offset              Pruning offset, unsigned, in score units
0x14        15:0    ls_mant             Logit scale mantissa
0x14        21:16   ls_shift            Logit scale shift
0x14        31:22   reserved
0x18        63:0    q_base              Query rows, 64-byte aligned
0x20        63:0    out_base            Output rows, 64-byte aligned
0x28        63:0    bt_base             Block table, 64-byte aligned
0x30        63:0    kv_base             Page pool, 4 KiB aligned
0x38        31:0    bt_length           Entries in the block table
0x3C        31:0    append_fence        Appended packet count to wait for
0x40 + 4i   31:0    position[i]         Causal position of query row i, i = 0 to 15
=========== ======= =================== ===================================================

The descriptor is checked before anything else of the job is read. Every one of
the following conditions must hold, and a descriptor that fails any of them
completes with status DESC_ERROR, reads nothing more and writes no output:

* head_dim is 64 or 128,
* 1 ≤ group_size ≤ GROUP,
* 1 ≤ context_length ≤ 131,072,
* position[i] < context_length for every i < group_size,
* kv_base[11:0] is 0, and q_base[5:0], out_base[5:0] and bt_base[5:0] are 0,
* bt_length ≥ ceil(context_length / 64).

Positions of rows at or above group_size are ignored. A decode job sets every
position to context_length − 1, and a prefill chunk gives each row its own
position.

Completion Record
=================

Every job retires with exactly one 32-byte completion record, written at
cq_base + 32 × CQ_TAIL. Its fields are given in the following table.

=========== ======= =================== ===================================================
Byte        Bits    Field               Meaning
=========== ======= =================== ===================================================
0x00        31:0    tag                 Descriptor tag
0x04        7:0     status              Completion status, below
0x04        15:8    queue               Queue number
0x04        23:16   cluster             Cluster that ran the job, 0xFF if none
0x04        31:24   reserved            0
0x08        31:0    sq_index            Submission ring index of the descriptor
0x0C        31:0    survivors           Pairs that passed the final filter
0x10        31:0    key_beats           Key plane beats received
0x14        31:0    value_beats         Value plane beats received
0x18        31:0    weight_underflow    Survivors whose weight exponent is 28 or more
0x1C        31:0    reserved            0
=========== ======= =================== ===================================================

The status codes are given in the following table.

======= =============== ===================================================
Code    Status          Meaning
======= =============== ===================================================
0       OK              Output rows written
1       DESC_ERROR      Descriptor check failed, no data read, no output written
2       READ_ERROR      Error response on a query, key or value read
3       FAULT           Block-table translation fault
4       WRITE_ERROR     Error response on an output row write, every row written
5       ABORTED         Removed by an abort request
======= =============== ===================================================

For DESC_ERROR the four counters are 0. For READ_ERROR, FAULT and ABORTED the
counters are unspecified and tests do not compare them. For OK and WRITE_ERROR,
survivors, value_beats and weight_underflow are exact and follow from the
arithmetic section. value_beats is 12 times the number of value sectors that
hold a survivor. key_beats depends on timing when the adaptive threshold prunes
or lookahead is on. With the offset at 2^32 − 1 and lookahead off it is
12 × ceil(V / tps), where V is the largest visible end over the job's rows
(section "Pair Visibility").

Fault Record
============

Every fault produces one 32-byte fault record. It is written at
fault_base + 32 × FAULT_TAIL when the fault ring has room and is always held in
``FAULT_LAST0`` to ``FAULT_LAST7``. Its fields are given in the following
table.

=========== ======= =================== ===================================================
Byte        Bits    Field               Meaning
=========== ======= =================== ===================================================
0x00        31:0    tag                 Job tag, append header tag, or 0 for DESC_READ
0x04        7:0     cause               Fault cause, below
0x04        11:8    queue               Queue, 0xF for an append fault
0x04        15:12   source              0 command, 1 fetch, 2 translator, 3 append, 4 writeback
0x04        23:16   cluster             Cluster of the job, 0xFF if none
0x04        31:24   reserved            0
0x08        63:0    address             Failing byte address
0x10        31:0    lpage               Logical page, 0 if none
0x14        31:0    entry               Block-table entry value for translator causes other than
                                        FILL_READ, else 0
0x18        63:0    reserved            0
=========== ======= =================== ===================================================

The causes, their sources and the failing address are given in the following
table.

======= =================== ======= ===========================================================
Cause   Name                Source  Address
======= =================== ======= ===========================================================
1       DESC_READ           0       Descriptor beat that returned the error
2       QUERY_READ          1       Query beat that returned the error
3       KEY_READ            1       Key beat that returned the error
4       VALUE_READ          1       Value beat that returned the error
5       ENTRY_INVALID       2       Block-table entry
6       PAGE_BOUND          2       Block-table entry that lies past bt_length
7       POOL_BOUND          2       Block-table entry
8       TENANT              2       Block-table entry
9       FILL_READ           2       Block-table line that returned the error
10      APPEND_FORMAT       3       0
11      APPEND_XLATE        3       Block-table entry
12      APPEND_WRITE        3       Write that returned the error
13      RECORD_WRITE        4       Record that failed to write
======= =================== ======= ===========================================================

For a job's read error the failing beat is the first beat of the burst that
returned an error, and its address is the burst address plus 64 times the beat
number. lpage holds the logical page for key, value, translator and append
causes, and 0 otherwise. For APPEND_XLATE the entry field holds the entry value
when one was read, and 0 for a page past bt_length.

Append Packet
=============

An append packet carries one new token's key and value rows. It is one header
beat, then the K row, then the V row, with ``s_axis_tlast`` on the last beat.
Each row is 2H bytes in 16-bit containers laid out as a query row, so a packet
is 9 beats at H = 128 and 5 beats at H = 64. The header fields are given in the
following table. Header bytes 0x1E to 0x3F are ignored.

=========== ======= =================== ===================================================
Byte        Bits    Field               Meaning
=========== ======= =================== ===================================================
0x00        63:0    bt_base             Block table of the sequence, 64-byte aligned
0x08        63:0    kv_base             Page pool, 4 KiB aligned
0x10        31:0    token               Logical token index, below 131,072
0x14        31:0    bt_length           Entries in the block table
0x18        31:0    tag                 Copied into fault records
0x1C        7:0     head_dim            H, 64 or 128
0x1D        7:0     tenant              Compared with the block-table entry
=========== ======= =================== ===================================================

The block translates logical page token / 64 and writes the token's bits into
sector s = (token mod 64) / tps of each of the 12 key planes and each of the 12
value planes. Only the bytes that hold the token are strobed, which are bytes
u × H / 8 to (u + 1) × H / 8 − 1 of the sector for position u. No other byte of
memory is written.

The value planes of the sector are written first, as one burst of 12 beats in
plane order that is split in two where it crosses a 4 KiB boundary. The 12 key
planes follow as single-beat bursts, plane 0 first. A packet is written only
after its last beat has been accepted, so a packet dropped for its format
issues no write. A header that fails the field checks is not registered in
the in-flight table. Packets are translated and written in header order, and
the stream is backpressured while the in-flight table is full.

======================
Normal Operation
======================

Queues and Rings
================

The block has 8 queues. Each queue has a submission ring of descriptors and a
completion ring of records in host memory. The host writes descriptors at
SQ_TAIL, advances ``SQ_TAIL`` (the doorbell), and the block takes descriptors
at ``SQ_HEAD``. The block writes completion records at ``CQ_TAIL``, and the
host consumes them and advances ``CQ_HEAD``. Indices wrap at the ring size.

The submission ring holds a descriptor when SQ_HEAD ≠ SQ_TAIL, so a ring of N
entries holds at most N − 1 descriptors. The completion ring has space when
(CQ_TAIL + 1) mod CQ_SIZE ≠ CQ_HEAD, so CQ_SIZE must be at least 2.

A queue is eligible when it is enabled, not stopped, not busy, holds a
descriptor and has completion space, and when no quiesce or abort is requested.
Because a queue that is busy is not eligible, a queue has at most one job in
flight and its completion records follow ring order. Completion records of
different queues may be written in any order.

Arbitration
===========

The arbiter serves eligible queues by weighted round robin. In one arbitration
round a queue may start as many jobs as its weight in ``ACT_WEIGHTS``. A round
ends when no queue that holds a descriptor has weight left. It also ends early
when a cluster is free, an eligible queue has no weight left, and every queue
that holds a descriptor and weight has its job running. Every queue's weight is
then reloaded. The order in which eligible queues are served within this rule is
free, and no result depends on it.

Job Flow
========

A job runs through the following steps.

1. The descriptor at SQ_HEAD is fetched and checked, and the queue becomes
   busy. A failed check writes a DESC_ERROR record at once, uses no cluster
   and advances SQ_HEAD.
2. A job whose append_fence_en is set and whose fence is not met
   (APPEND_COUNT < append_fence, unsigned) is parked in its queue, and
   ``QSTATUS.fence_wait`` is set. A parked job holds no cluster and does not
   hold the arbiter, so other queues keep running. It moves on when
   APPEND_COUNT reaches append_fence.
3. The job is dispatched to the lowest-numbered free cluster in service, and
   SQ_HEAD advances. The job uses the active settings of the moment of
   dispatch for its whole run.
4. The cluster reads the query rows, streams key planes, prunes, computes the
   softmax weights and accumulates the values of survivors, as given in the
   arithmetic section.
5. Writeback divides, rounds and writes every output row. After every output
   write response has returned, the completion record is written.
6. After the record's write response, CQ_TAIL advances, the queue's completion
   interrupt cause is set and the queue's busy bit clears.

A job reads its descriptor, its query rows, the block-table lines of the pages
it uses, the key sectors that still hold a live pair at each plane, and the
value sectors that hold a survivor. With lookahead on it may also read later
planes of a key sector whose pairs an earlier plane pruned. A lookahead run
can be followed by a lookahead run of its own, so such a sector can be read
up to plane 11. The block
may also read ahead the block-table line after the furthest line that the
job's lookups have reached, when that line's first page is below bt_length.
It reads nothing else. Every logical page below ceil(V / 64), where V is the
largest visible end over the job's rows, is translated and its plane-0 sectors
that hold a visible token are read. A translation fault on any of those pages
therefore ends the job with FAULT, unless another error stops it first.

Pair Visibility
===============

For row i below group_size the visible end is
visible_end[i] = min(position[i] + 1, context_length). Pair (i, j) is live at
the start of the job when i < group_size and j < visible_end[i]. A pair that is
not live is never scored, never contributes a bound and never reaches the
softmax. Rows at or above group_size are not computed. Because position[i] is
at least 0, token 0 is visible to every row.

=============
Arithmetic
=============

This section defines every result bit-exactly. A reference model that
implements it reproduces the survivor set, the completion record counters and
every output element to within the tolerance of section "Output".

Notation
========

q[i][h] is element h of query row i, sign-extended from its 12 bits. K[j][h]
and V[j][h] are the INT12 key and value elements of token j. bit_k(x) is bit
11 − k of the 12-bit two's complement form of x, so

.. code-block:: text

   x = -2^11 * bit_0(x) + sum over r = 1..11 of 2^(11-r) * bit_r(x)

Minus infinity is a distinct value below every number. Shifts written >>> are
arithmetic and round toward minus infinity. Shifts written >> are logical on
unsigned values.

Scores and Bounds
=================

The scores and bounds of a pair (i, j) after plane k are:

.. code-block:: text

   P[i]        = sum over h of q[i][h] where q[i][h] > 0          19-bit signed
   N[i]        = sum over h of q[i][h] where q[i][h] < 0          19-bit signed
   D_k[i][j]   = sum over h of q[i][h] * bit_k(K[j][h])           19-bit signed
   A_k[i][j]   = -2^11 * D_0 + sum over r = 1..k of 2^(11-r) * D_r  31-bit signed
   S[i][j]     = A_11                                              31-bit signed
   margin_ub[i][k] = P[i] * (2^(11-k) - 1)
   margin_lb[i][k] = N[i] * (2^(11-k) - 1)
   UB_k = A_k + margin_ub[i][k]                                    32-bit signed
   LB_k = A_k + margin_lb[i][k]                                    32-bit signed

No intermediate value overflows its width. LB_k ≤ S ≤ UB_k for every k, and
LB_11 = UB_11 = S.

Threshold and Pruning
=====================

Token j belongs to tile j / 256. For each row i the threshold unit holds a
committed maximum G, which is minus infinity at the start of the job, and a
tile maximum T(t) for each open tile t, which is minus infinity when the tile
opens. Every lower bound LB_k of a live pair of tile t, computed after plane k
whether or not the pair is then pruned, updates T(t) := max(T(t), LB_k).

A pair of tile t is judged against the threshold

.. code-block:: text

   eta(t) = max(G, max over open tiles u <= t of T(u)) - offset     34-bit signed

and eta(t) is minus infinity while every term of the maximum is minus
infinity. After plane k a live pair is pruned when UB_k < eta(t), a strict
34-bit signed compare. The hardware may use any threshold at or below the value
this rule gives at that moment, because thresholds only rise. Which planes are
read therefore depends on timing, but the survivor set does not.

When tile t retires, tiles retiring in token order, M(t) = max(G, T(t)) and
then G := M(t). The final filter keeps a pair of tile t when it is live after
plane 11 and S ≥ M(t) − offset (34-bit signed). M(t) equals the largest score
S over the live pairs of row i in tiles 0 to t, because the pair that holds
that maximum is never pruned. The survivor set of the job is therefore exactly

.. code-block:: text

   { (i, j) live : S[i][j] >= max over live (i, j') with j'/256 <= j/256 of S[i][j'] - offset }

and a reference model computes it without any timing. An offset of 2^32 − 1
prunes nothing. A query with every element zero has exact bounds from plane 0
and prunes nothing, because the compare is strict. The survivors field of the
completion record counts this set.

Softmax Weights
===============

The weight of a survivor (i, j) of tile t is taken from d = M(t) − S, which is
unsigned and at most 2^31. The exponent and its parts are:

.. code-block:: text

   e = min( floor(d * ls_mant / 2^ls_shift), 65535 )
   k = e >> 10          integer part, 0..63
   g = e & 1023         fraction in 1/1024
   j = g >> 4           table index, 0..63
   r = g & 15           interpolation step, 0..15

The exp2 table has 65 entries of 17 bits, rounded half up:

.. code-block:: text

   T2[j] = floor(65536 * 2^(-j/64) + 1/2)        j = 0..64

so T2[0] = 65536, T2[1] = 64830, T2[32] = 46341, T2[63] = 33125 and
T2[64] = 32768. The weight mantissa is interpolated and saturated:

.. code-block:: text

   m = T2[j] - (((T2[j] - T2[j+1]) * r + 8) >> 4)
   m = min(m, 65535)

The weight is p = m × 2^−16 × 2^−k. It is carried as a 16-bit mantissa m, from
0x8000 to 0xFFFF, and a 6-bit exponent k. The exponent e is thus the base-2
logarithm of 1/p in units of 2^−10, and software chooses ls_mant and ls_shift
so that d × ls_mant / 2^(ls_shift + 10) is the logit difference in base 2.

Rescaling
=========

Each row's accumulators and denominator are rescaled when a tile raises its
maximum. At the retirement of tile t, for each row i, let G_old be G before the
tile is committed. If G_old is minus infinity or M(t) = G_old, nothing is
rescaled. Otherwise d_f = M(t) − G_old is passed through the same exponent and
table path to give (m_f, k_f), and

.. code-block:: text

   acc[i][h] := (acc[i][h] * m_f) >>> (16 + k_f)
   den[i]    := (den[i] * m_f) >> (16 + k_f)

The rescale is applied before the pairs of tile t are added. Note that a
negative accumulator shifted by more than its width becomes −1, not 0.

Accumulation
============

Each survivor (i, j) of tile t adds its value row with its weight (m, k):

.. code-block:: text

   acc[i][h] += ((m * V[j][h]) << 12) >>> k       58-bit signed
   den[i]    += (m << 12) >> k                    46-bit unsigned

Accumulators and denominators start at 0 for every job. The order of additions
within a tile is free, because the sum is exact. A survivor with k ≥ 28 adds 0
to den[i]. It is still fetched and accumulated, and it is counted in the
weight_underflow field of the completion record. No survivor is dropped for a
small weight. Neither sum can overflow at 131,072 tokens.

Output
======

After the last tile, output element h of row i is

.. code-block:: text

   o[i][h] = BF16_RNE( acc[i][h] / den[i] )

that is, the exact quotient rounded once to the nearest BF16 value, ties to
even. Every output element equals this value in all 16 bits, ties and a
rounding carry into the exponent included. den[i] is never 0 for a computed
row, because token 0 is visible to every row and the pair that holds the
maximum has m ≥ 0x8000 and k = 0. A zero quotient is written as +0. No NaN, infinity or
subnormal value can arise, since every non-zero quotient lies between 2^−46
and 2048 in magnitude.

The quotient is estimated with a table reciprocal and one Newton step, which
is accurate enough to pick the two BF16 values that can be the result. The
choice between them is made by an exact integer compare of the magnitude of
acc[i][h] against den[i] times the midpoint of the two, so a tie or a near
tie is never rounded the wrong way.

Error Bound
===========

Against float64 dense attention computed with NumPy, every output element stays
within a bound set by the pruned probability mass of its row. For row i let M
be the exact maximum score over its visible pairs, s = ls_mant / 2^(ls_shift +
10), and

.. code-block:: text

   Z     = sum over visible j of 2^(-(M - S[i][j]) * s)
   mu    = (sum over visible j that did not survive of 2^(-(M - S[i][j]) * s)) / Z
   V_max = max over visible j and all h of |V[j][h]|
   o_ref = sum over visible j of 2^(-(M - S[i][j]) * s) * V[j][h] / Z

Each output element must satisfy

.. code-block:: text

   |o_hw - o_ref| <= 2 * mu * V_max + eps * V_max + 2 * ulp_bf16(max(|o_ref|, |o_hw|))
   eps = 2^-8 + R * 2^-7

where R is the number of rescales applied to row i and ulp_bf16(x) is the
spacing of BF16 values at x. The term 2^−8 covers three effects together. The
floor in the exponent can raise a weight by a factor of up to 2^(2^−10), the
table and interpolation add a smaller error, and the floor of each shifted
product and denominator term loses less than one unit against a denominator of
at least 2^28 − 2^12. The ulp term covers the BF16 rounding of the output
with a margin of one more ulp. The testbench checks every output
element against this bound, or against a tighter bound that the reference
model derives for the case.

=================
Register Map
=================

Conventions
===========

Registers are 32 bits wide at byte offsets in a 4 KiB space. The access types
are given in the following table.

======= ===============================================================
Type    Behaviour
======= ===============================================================
RO      Read only. A write is ignored and answered OKAY.
RW      Read and write. Unused bits read as 0.
W1C     Writing 1 to a bit clears it. Writing 0 has no effect.
WO      Write only, reads return 0.
CMD     Writing 1 to a bit starts an action. Reads return status.
======= ===============================================================

A read of an address that holds no register returns 0 with SLVERR, and a write
to such an address is ignored and answered SLVERR. When the hardware sets a W1C
bit in the same cycle as the host clears it, the bit stays set.

Global Registers
================

The global registers are listed in the following table.

=============== ======================= ======= =============== ================================================
Offset          Name                    Type    Reset           Content
=============== ======================= ======= =============== ================================================
0x000           ID                      RO      0x42534B41      Block identifier
0x004           BUILD                   RO      see below       Build sizes and version
0x010           IRQ_CAUSE               W1C     0               Interrupt causes
0x014           IRQ_ENABLE              RW      0               Interrupt enables, same bits as IRQ_CAUSE
0x018           ERROR                   W1C     0               Queues stopped by errors
0x020           SET_RDLIMIT             RW      0x00000040      Shadow read-ID limit
0x024           SET_BURSTCAP            RW      0x00000010      Shadow key burst cap
0x028           SET_FLAGS               RW      0x00000003      Shadow flags
0x02C           SET_POOL                RW      0x00800000      Shadow page-pool limit
0x030           SET_WEIGHTS             RW      0x11111111      Shadow queue weights
0x034           SET_COMMIT              CMD     0               Settings commit
0x040           ACT_RDLIMIT             RO      0x00000040      Active read-ID limit
0x044           ACT_BURSTCAP            RO      0x00000010      Active key burst cap
0x048           ACT_FLAGS               RO      0x00000003      Active flags
0x04C           ACT_POOL                RO      0x00800000      Active page-pool limit
0x050           ACT_WEIGHTS             RO      0x11111111      Active queue weights
0x060           INV_BASE_LO             RW      0               Invalidate range, first entry address [31:0]
0x064           INV_BASE_HI             RW      0               Invalidate range, first entry address [63:32]
0x068           INV_COUNT               RW      0               Invalidate range, entries [31:0]
0x06C           INV_CMD                 CMD     0               Invalidate command and status
0x070           FENCE                   RW      0               Clusters out of service
0x074           FENCE_STATUS            RO      0               Fence done per cluster
0x080           FAULT_BASE_LO           RW      0               Fault ring base [31:0], 32-byte aligned
0x084           FAULT_BASE_HI           RW      0               Fault ring base [63:32]
0x088           FAULT_SIZE              RW      0               Fault ring entries, 0 to 65,536, 0 for no ring
0x08C           FAULT_TAIL              RO      0               Next entry the block writes
0x090           FAULT_HEAD              RW      0               Next entry the host reads
0x094           FAULT_STATUS            W1C     0               Bit 0 is the sticky fault ring overflow
0x0A0 + 4w      FAULT_LAST0..7          RO      0               Latest fault record, word w is bytes 4w to 4w + 3
0x0C0           APPEND_COUNT            RO      0               Append headers accepted since reset
0x0FC           PERF_CTRL               WO      0               Bit 0 clears every performance counter
0x100 + 4n      PERF0..24               RO      0               Performance counters, section "Performance Counters"
0x400 + 0x40q   queue q registers                               Queues 0 to 7, below
=============== ======================= ======= =============== ================================================

Every other offset below 0x400, and offsets 0x30 to 0x3C of each queue block,
are unmapped.

BUILD
-----

The fields of BUILD are given in the following table. The register reads
0x00011108 in the small build and 0x00012410 in the large build.

======= =============== ===================================================
Bits    Field           Value
======= =============== ===================================================
7:0     group           GROUP, 8 or 16
11:8    clusters        1 or 4
15:12   read_ports      1 or 2
23:16   version         1
31:24   reserved        0
======= =============== ===================================================

IRQ_CAUSE and IRQ_ENABLE
------------------------

A cause bit is set by its event whatever the enable. The ``irq`` output is high
while any bit of IRQ_CAUSE is set together with the same bit of IRQ_ENABLE,
one cycle after the bits meet. The cause bits are given in the following table.

======= =================== ===========================================================
Bit     Cause               Set when
======= =================== ===========================================================
7:0     completion[q]       A completion record of queue q has been written (any status)
8       fault               A fault record has been produced
9       quiesce_done        A queue's QSTATUS.quiesce_done is set
10      abort_done          A queue's QSTATUS.abort_done is set
11      fence_done          A bit of FENCE_STATUS is set
12      invalidate_done     An invalidate has completed
13      commit_done         A settings commit has copied the shadow set
14      record_error        A completion or fault record write returned an error
15      queue_stop          A queue stopped on a descriptor read error
16      fault_overflow      A fault record was dropped because the fault ring was full
17      queue_idle          A queue's busy bit cleared and the queue cannot start another job by itself, see below
31:18   reserved            Read as 0
======= =================== ===========================================================

The queue_idle cause is set when a queue's busy bit clears while its
submission ring is empty, its enable is 0, it is stopped, or a quiesce or abort
is requested. It tells the host that the queue's buffers are free.

ERROR
-----

Bit q of [7:0] is set when queue q was stopped by a failed record write, and
bit 8 + q when queue q was stopped by a descriptor read error. Clearing a bit
does not restart the queue.

Settings
--------

The SET registers form the shadow set and the ACT registers the active set.
The host may write the shadow set at any time. The active set changes only
through a commit, and a running job keeps the set it was dispatched with. The
fields are given in the following table.

=============== ======= =============== ===============================================================
Register        Bits    Field           Meaning
=============== ======= =============== ===============================================================
SET_RDLIMIT     6:0     rd_id_limit     Reads outstanding per port. 0 acts as 1, values above 64 act as 64
SET_BURSTCAP    4:0     burst_cap       Longest key burst in beats. 0 acts as 1, values above 16 act as 16
SET_FLAGS       0       lookahead       Request later planes of a run while plane k is in flight
SET_FLAGS       1       tenant_check    Compare the entry tenant with the job or header tenant
SET_POOL        23:0    pool_limit      A ppn must be below this value
SET_WEIGHTS     4q+3:4q weight[q]       Jobs queue q may start per arbitration round. 0 acts as 1
=============== ======= =============== ===============================================================

A field reads back as written, including the values that act as another. The
read-ID limit, burst cap and lookahead change only the timing and key_beats,
never a result. The pool limit and tenant check decide translation faults.

Writing 1 to SET_COMMIT bit 0 requests a commit, and SET_COMMIT bit 0 reads 1
while a commit is pending. A second request while one is pending is merged
with it. The commit stops dispatch, waits until no job is running on any
cluster, copies the whole shadow set to the active set in one cycle, sets
IRQ_CAUSE.commit_done and resumes dispatch. Jobs parked on their append fence
are not running and do not delay the commit.

Invalidate
----------

An invalidate removes cached block-table translations. The range form covers
the entries at byte addresses INV_BASE to INV_BASE + 4 × INV_COUNT − 1, and the
all form covers every entry. The range is captured when the command is written.
The fields of INV_CMD are given in the following table.

======= =============== ======= ===========================================================
Bit     Field           Access  Meaning
======= =============== ======= ===========================================================
0       start_range     W       Start an invalidate of the range
0       busy            R       An accepted invalidate has not completed
1       start_all       W       Start an invalidate of every entry
1       pending         R       Two accepted invalidates have not completed
======= =============== ======= ===========================================================

At most two invalidates are accepted and not completed, and one runs at a
time. A start written while one is pending is ignored. A start written in the
cycle where the running invalidate completes is taken, because that
completion frees its place. A write with
both start bits set starts one invalidate of every entry. Every invalidate
completes once and sets IRQ_CAUSE.invalidate_done, and the guarantees are
given in section "Invalidate and Lookups".

A start makes the fills in flight stale and replays the lookups that wait on
them (section "Invalidate and Lookups", rule 5). The replayed lookups issue
their fills in the new epoch, so they never hold the invalidate's completion,
and such a fill counts as an affected read of the next invalidate.
The next invalidate starts only after the answer to every lookup that the
previous start replayed has been taken by its client, and 32 cycles after the
last of them, so it can neither make the new fill of such a lookup stale nor
flip the epoch before that lookup's read can be issued. A job therefore keeps
making progress while the host invalidates back to back.

The block drops whole 64-byte lines of 16 entries, so it drops every cached
translation of a line that holds an entry of the range. A range invalidate
with INV_COUNT 0 covers no entry. It still flips the epoch and completes by
the same rule as any other.

INV_CMD.busy is set from the cycle after the write that starts an invalidate
until the last one completes, and it clears one cycle before
IRQ_CAUSE.invalidate_done is set. INV_CMD.pending is set while two accepted
invalidates have not completed, and it clears in the cycle the interrupt
cause is set.

Cluster Fence
-------------

In the large build, setting FENCE bit c takes cluster c out of service. Its
running job, unless already in writeback, is stopped as in a quiesce and
returns to the head of its queue, and the queue dispatches it again to another
cluster. Because no result depends on the cluster or on timing, the job's
outcome is unchanged, unless a settings commit takes effect between the two
dispatches. The job then runs entirely with the new set, as every job
dispatched after a commit does. FENCE_STATUS bit c is set once cluster c holds no state
of any job, and IRQ_CAUSE.fence_done is set with it. As for a quiesce, this
happens within 1,000 cycles of the return of the stopped job's last read, or
at once when the cluster holds no job. Clearing FENCE bit c
returns the cluster to service and clears FENCE_STATUS bit c. When every
cluster is fenced, no job is dispatched. In the small build both registers read
0 and writes are ignored.

Fault Ring
----------

Fault records go to a ring at FAULT_BASE with FAULT_SIZE entries. The ring is
full when (FAULT_TAIL + 1) mod FAULT_SIZE = FAULT_HEAD, counting records whose
writes are still outstanding. A record that finds the ring full is dropped,
FAULT_STATUS.overflow and IRQ_CAUSE.fault_overflow are set, and the record is
still held in FAULT_LAST. Nothing in the block waits for fault ring space. With
FAULT_SIZE 0 no record is written to memory and no overflow is reported.
FAULT_TAIL advances when a record's write response returns. The block writes
one fault record at a time, and up to four more wait in the block. A record
that arrives while four wait is dropped and reported as for a full ring. A
fault record whose write fails advances nothing, and the next record is written
to the same entry. The RECORD_WRITE record of that failure carries the failed
record's tag, queue and cluster and the failed entry's address. It is held in
FAULT_LAST, sets IRQ_CAUSE.fault and is not written to the ring. A write of
FAULT_SIZE above 65,536 is ignored. The low 5 bits of FAULT_BASE are ignored,
and they read back as written. Writing FAULT_SIZE sets FAULT_HEAD and
FAULT_TAIL to 0, and a FAULT_HEAD value at or above FAULT_SIZE is ignored. The
fault ring must be programmed before any queue is enabled or any packet is
appended, because a record being written while FAULT_BASE or FAULT_SIZE changes
goes to an unspecified entry.

Writes While Jobs Run
=====================

The effect of a write to a global register while queues are enabled or jobs
run is given in the following table. Queue registers are covered in the next
table.

========================================== =====================================================================
Register                                   Write while queues are enabled or jobs run
========================================== =====================================================================
SET_RDLIMIT to SET_WEIGHTS                 Taken into the shadow set, the active set is unchanged
SET_COMMIT                                 Commit requested, copied when no job runs
IRQ_CAUSE, IRQ_ENABLE, ERROR               Taken at once
INV_BASE_LO, INV_BASE_HI, INV_COUNT        Taken, a running or pending invalidate keeps its captured range
INV_CMD                                    Starts an invalidate or makes one pending
FENCE                                      Taken at once, as in section "Cluster Fence"
FAULT_BASE_LO, FAULT_BASE_HI, FAULT_SIZE   Taken at once, see section "Fault Ring"
FAULT_HEAD, FAULT_STATUS                   Taken at once
PERF_CTRL                                  Counters cleared at once and keep counting
========================================== =====================================================================

Queue Registers
===============

The registers of queue q lie at 0x400 + 0x40 × q. They are listed in the
following table, with the effect of a write while the queue is enabled or busy.

======= =============== ======= ======= =========================================== =================================
Offset  Name            Type    Reset   Content                                     Write while enabled or busy
======= =============== ======= ======= =========================================== =================================
0x00    SQ_BASE_LO      RW      0       Submission ring base [31:0], 128-byte       Ignored
                                        aligned
0x04    SQ_BASE_HI      RW      0       Submission ring base [63:32]                Ignored
0x08    SQ_SIZE         RW      0       Entries, 0 to 65,536, 0 for no ring         Ignored
0x0C    SQ_TAIL         RW      0       Doorbell, index after the last descriptor   Taken
0x10    SQ_HEAD         RO      0       Next descriptor the block takes             Ignored
0x14    CQ_BASE_LO      RW      0       Completion ring base [31:0], 32-byte        Ignored
                                        aligned
0x18    CQ_BASE_HI      RW      0       Completion ring base [63:32]                Ignored
0x1C    CQ_SIZE         RW      0       Entries, 0 to 65,536, 0 for no ring         Ignored
0x20    CQ_HEAD         RW      0       Host's consumer index                       Taken
0x24    CQ_TAIL         RO      0       Next record the block writes                Ignored
0x28    QCTRL           RW      0       Enable, quiesce and abort requests          Taken
0x2C    QSTATUS         RO/W1C  0       Queue status                                Bits 3:2 clear
======= =============== ======= ======= =========================================== =================================

Ring base and size registers are taken only while the queue is disabled and not
busy, and a write at another time is ignored. Writing SQ_SIZE sets SQ_HEAD and
SQ_TAIL to 0, and writing CQ_SIZE sets CQ_HEAD and CQ_TAIL to 0. The low bits
of a base below its alignment are ignored, and they read back as written. A
write of SQ_SIZE or CQ_SIZE above 65,536, or of SQ_TAIL or CQ_HEAD at or above
its ring size, is ignored. SQ_TAIL and CQ_HEAD may be written at any time, and
a descriptor is taken only after the SQ_TAIL write that covers it has been
accepted.

The fields of QCTRL are given in the following table.

======= =============== ===================================================================
Bit     Field           Meaning
======= =============== ===================================================================
0       enable          The queue may take descriptors. A 0 to 1 change clears QSTATUS
                        bits 4:2
1       quiesce         Stop the queue at a plane-round boundary and leave its job in the ring
2       abort           Stop the queue at a plane-round boundary and retire its job ABORTED
31:3    reserved        Read as 0
======= =============== ===================================================================

Clearing enable stops the queue from taking new descriptors. A running job is
not stopped by it and completes normally. A quiesce or abort request is a
level. The queue starts no descriptor fetch while either is set (section
"Quiesce and Abort"), and it resumes when the host clears the request. When
both are set the abort applies, and both done bits are set when it ends.

The fields of QSTATUS are given in the following table.

======= =============== ======= ===========================================================
Bit     Field           Access  Meaning
======= =============== ======= ===========================================================
0       enabled         RO      Copy of QCTRL.enable
1       busy            RO      The queue holds a job, from descriptor fetch to record
2       quiesce_done    W1C     A quiesce has ended
3       abort_done      W1C     An abort has ended
4       stopped         RO      Stopped by an error, cleared by enabling the queue
5       fence_wait      RO      A job is parked on its append fence
31:6    reserved        RO      Read as 0
======= =============== ======= ===========================================================

QSTATUS.busy is set when the queue's descriptor fetch starts. It clears after
the write response of the job's completion record, when a quiesce or fence
leaves the job in its ring, or when a descriptor read error stops the queue.
The host may reuse the queue's rings, descriptors, query rows and output buffers
only while busy is clear.

======================
Ordering Rules
======================

This section gives the outcome wherever two requests meet on one address or
resource, or states that the order is free.

Register Access
===============

Register writes take effect in the order their responses are given. A read
that is accepted before the response of a write to the same register may
return the old or the new value, so the host must wait for the write response
before it relies on the write. The descriptor of a job is read once, at fetch,
and a running job is never affected by later register writes other than
QCTRL, FENCE and INV_CMD.

Doorbell and Descriptor Fetch
=============================

A descriptor is fetched only after the SQ_TAIL write that makes it part of the
ring has been accepted. The host must write the descriptor to memory, and the
write must be visible, before it writes the doorbell. A descriptor is fetched
again when a quiesce or fence returns its job to the ring.

Settings Commit and Dispatch
============================

A job dispatched before the commit copies the shadow set runs entirely with
the old active set, and a job dispatched after it runs entirely with the new
one. No job runs with a mix. No job is dispatched while a commit is pending.
Descriptor fetches and DESC_ERROR records may proceed meanwhile, and jobs parked
on their fence stay parked.

Append and Attention Reads
==========================

The acceptance of an append header is the ordering point. The packet is
registered in the in-flight table, untranslated, in the cycle its header is
accepted, and the following rules apply from that cycle.

1. Every key and value run of every job is held while any registered packet
   is untranslated, and while the physical sector (kv_base, ppn, sector) of a
   translated packet lies in the run. Runs are compared by physical sector, so
   a run that reaches the page through another block table, as after a fork
   or a table copy, is held as well.
2. A read is issued in the first cycle its ARVALID is high, because it cannot
   be withdrawn after that. A run is compared with the in-flight table when AR
   issue takes it, and a run taken before a header is accepted is issued
   before the cycle of acceptance. A header is therefore accepted only in a
   cycle in which every run is held, after a cycle in which every run was held
   and no taken run waited for the AR channel of any read port. Runs are held
   from the cycle after a header is first offered for as long as it waits with
   a free slot, while the last beat that a packet's head dimension calls for
   is due, and in the cycle after the last beat of any packet. A header after
   an idle stream is accepted no earlier than the second cycle after it is
   first offered. A header that directly follows the last beat of a
   well-formed packet, or the end of reset, can be accepted at once.
3. A held run gives back its translation and its epoch count. It repeats the
   lookup once the packet that holds it is translated or its entry has
   cleared.
4. A packet's entry clears when every write it issued has responded.
5. A packet whose translation faults is dropped. It has issued no write, so
   its in-flight entry and its epoch count clear at once. A packet dropped for
   a format error clears once the writes it issued have responded, and at
   once when it issued none.
6. APPEND_COUNT counts dropped packets as well. A fence over a dropped packet
   is therefore met, and the job reads the old data of that token. The
   APPEND_FORMAT or APPEND_XLATE fault record is the host's signal.
7. Two packets for the same physical sector are written in header order, so
   that the later packet's bytes remain when both name the same token.

The outcome for the host is as follows:

* a run issued to memory after an append header was accepted reads the
  packet's data in every plane,
* a run issued before the header was accepted may read old or new bytes of the
  appended token, and never a byte of another token, because the writes
  strobe only the token's bytes,
* a job that must see an appended token must therefore be dispatched after the
  packet's header is accepted, which the host ensures with append_fence,
* a running job that does not see the appended token is unaffected.

The host must not rewrite a block-table entry while a packet through it is in
flight. After it rewrites an entry, it must wait for the invalidate of that
entry to complete before it streams a packet through it. Otherwise the packet
writes to the page of the old translation.

Invalidate and Lookups
======================

Every key and value run is translated through a cache of block-table entries.
Each translation carries a one-bit epoch, and the block counts per epoch the
lookups, fills, reads and append writes still outstanding. A lookup and its
fill obey the following rules.

1. A lookup reads the cache and the epoch as they were before the clock edge
   at which it is taken, and it is counted in that epoch at that edge.
2. A lookup that misses joins a fill only if the fill is for the same entry,
   was issued in the current epoch and is not stale. Otherwise it issues its
   own fill, and it waits while no fill slot is free. The lookups of one read
   port are answered in order, so a lookup that misses holds the later
   lookups of its port until its fill returns.
3. A lookup that joins a fill in the cycle that fill returns is answered, or
   replayed, by that return.
4. Every fill is counted in its own epoch until it returns.
5. A stale or old-epoch fill installs nothing. Its waiting lookups are
   replayed in the current epoch, and their counts move with them. Replayed
   lookups are taken ahead of new lookups, one a cycle.
6. A fill read error faults only the lookups waiting on that fill, with cause
   FILL_READ. A lookup that hits the cache waits on no fill. A fill ahead that
   no lookup waits on reports nothing when it fails.
7. Invalid entries are never cached.

An invalidate obeys the following rules.

8. An invalidate covers every block-table rewrite made before it actually
   starts. A pending invalidate starts at the clock edge where the running one
   completes, or later, once the lookups that the last start replayed have
   been answered and 32 cycles have passed (section "Invalidate").
9. When it starts, the invalidate drops the matching cached translations,
   marks the fills in flight as stale and flips the epoch. In that cycle the
   drop wins over a fill install, and a fill returning in that cycle counts
   as old.
10. The drain check never runs in the flip cycle. From the cycle after, the
    invalidate waits until every lookup, fill, read and append write counted
    in the old epoch has returned or been dropped, and it then completes.
11. Aborts, quiesces and fences remove their job's waiting lookups. A lookup
    whose fill returned a fault before the stop is not removed. It is
    answered with that fault, which produces its fault record.

The outcome for the host is as follows:

* once an invalidate has completed, no read or append write uses a translation
  of a covered entry obtained before the invalidate started,
* the host must write the new block-table entries, and the writes must be
  visible, before it starts the invalidate,
* a lookup made while an entry is being rewritten may use the old or the new
  value, so the host either keeps the old and new pages equal until the
  invalidate completes or does not rewrite entries a running job uses,
* a job waiting for a stale fill continues with the new translation.

The invalidate completes within 1,000 cycles of the last return of an affected
read or response of an affected append write.

A lookup of the append unit follows the same rules. It belongs to no job, so
no abort, quiesce or fence removes it, and a fault it meets produces no
translator fault record. The append unit reports it as APPEND_XLATE.

Translation Cache
=================

The block caches 64 block-table entries in 16 slots. A slot holds a quarter
of a line, which is the four entries of one tile. Each cluster owns a fixed
share of the slots and the append path owns the rest. A fill writes only the
share of the lookup or job that asked for it, so an append lookup never waits
for slots that a job holds and no requester can take every slot. A lookup is
answered from any slot that holds its entry. The shares are given in the
following table.

=========== ========== ====================== ========================
Build       Clusters   Slots of each cluster  Slots of the append path
=========== ========== ====================== ========================
Small       1          14 (56 entries)        2 (8 entries)
Large       4          3 (12 entries)         4 (16 entries)
=========== ========== ====================== ========================

The slots are a quarter line because the large build has five requesters and
only four lines of capacity. Every cluster gets the same number of slots and
the append path at least two.

The block follows the head of each job, which is the furthest quarter that
the job's served lookups have reached. The following rules apply to a job's
share.

1. When the head enters the second quarter of a line, the next line of the
   job's block table is filled ahead, unless its first page lies at or past
   bt_length or its first quarter is already cached or being filled. A
   share of less than two lines (the large build) waits for the last
   quarter instead.
2. The quarters from the head to the end of the next line are never
   replaced, except by a fill of their own line.
3. A fill ahead waits until the share holds a slot outside rule 2 that has
   not been read or written since the last of the clears that the block
   makes every 1,024 cycles.
4. A fill for a miss installs the quarters from the missed one to the end of
   its line, as far as the share has slots outside rule 2. A miss in a line
   before the head's line installs only the missed quarter.
5. A new job on the cluster starts without a head, and the slots of the
   previous job can then all be replaced.

In the small build, a job whose lookups follow token order therefore reads
every line of its block table once, and the fill of each line after the
first is sent before the job's first lookup of that line. A large-build
share is smaller than a line, so such a job reads a line more than once,
up to three times in the translator bench.
The append path installs the quarters from the missed one on, as far as its
share allows, and fills nothing ahead.

Quiesce and Abort
=================

A quiesce or abort of a queue stops its job at a plane-round boundary. A job
parked on its fence, or fetched and still waiting for a cluster, is removed at
once. The queue starts no descriptor fetch while a request is set. A fetch
started before the request may issue its read afterwards, and its job is
stopped when the read returns. A quiesce leaves it in its ring, and an abort
retires it with an ABORTED record whose cluster field is 0xFF, even when the
descriptor fails its check. A running job that has not entered writeback issues
no more runs, and every read it has issued returns and is dropped. Its slots,
tiles, reorder entries, staging buffers, epoch counts and read IDs are
released. A quiesced job stays in its ring, SQ_HEAD returns to it and no record
is written. An aborted job retires with an ABORTED record. A job has entered
writeback when writeback has taken its first accumulator beat. Such a job is
not affected and retires with its own record.

The done bit is set within 1,000 cycles of the return of the job's last read,
or at once when the queue holds no job that the request stops. A block-table
fill that the job waits for counts as one of its reads. The busy bit clears only after
any record of the queue has been written, so a job in writeback can keep busy
set after done. The host may reuse the rings and output buffers when done is
set and busy is clear.

Exactly one completion record is written for every retired job. The record of a
stopped job is written after every query, key and value read of the job has
returned, while a block-table fill that the job does not wait for may still be
outstanding. When a read error or translation fault and an abort meet on one
job, the first of them to reach the command processor decides the status,
READ_ERROR or FAULT against ABORTED. When a quiesce meets an error, the first
decides whether the job retires with the error status or returns to its ring.
The fault record of the error is written in every case. A job in writeback
always retires with its writeback status. Read errors on beats that return
after the job was stopped are dropped without a record.

Block Tables Rewritten by the Host
==================================

The host may rewrite block-table entries while other sequences run. A running
job that uses a rewritten entry follows the rule of the invalidate above. The
page of the old translation may be freed or reused once an invalidate that
covers the entry, started after the rewrite, has completed.

Output Rows and Records
=======================

Writeback takes the accumulator rows of one job at a time. When jobs of
several clusters are ready, the next job is taken from the clusters in round
robin. A job's output rows are written in address order, in bursts of at most
16 beats that are split at every 4 KiB boundary. Output bursts and record
writes share the write master burst by burst in round robin, so a record may
be written between two bursts of a job's rows. Append writes take turns with
them in the same way, so that when both are waiting, every other burst is an
append write.

====================
Errors
====================

Every error and its action are given in the following table. No error of one
job changes the result of another.

=============================================== =============================== ===========================================
Error                                           Action                          Report
=============================================== =============================== ===========================================
Descriptor check fails                          Job not started                 DESC_ERROR record
Descriptor read error                           Queue stopped, SQ_HEAD kept     DESC_READ fault, ERROR bit 8 + q,
                                                                                IRQ queue_stop
Query, key or value read error                  Job stopped as in an abort      READ_ERROR record, QUERY_READ,
                                                                                KEY_READ or VALUE_READ fault
Entry invalid                                   Job stopped as in an abort      FAULT record, ENTRY_INVALID fault
Logical page at or past bt_length               Job stopped as in an abort      FAULT record, PAGE_BOUND fault
ppn at or above ACT_POOL                        Job stopped as in an abort      FAULT record, POOL_BOUND fault
Tenant mismatch, tenant check on                Job stopped as in an abort      FAULT record, TENANT fault
Block-table fill read error                     Waiting jobs stopped            FAULT record, FILL_READ fault
Output row write error                          Every row still written         WRITE_ERROR record
Completion record write error                   Queue stopped                   RECORD_WRITE fault, ERROR bit q,
                                                                                IRQ record_error
Fault record write error                        Queue named by it stopped       RECORD_WRITE in FAULT_LAST only,
                                                                                IRQ record_error
Append header malformed                         Packet dropped                  APPEND_FORMAT fault
Append translation fault                        Packet dropped                  APPEND_XLATE fault
Append write error                              Other writes complete           APPEND_WRITE fault
Fault ring full                                 Record dropped                  FAULT_STATUS.overflow, IRQ fault_overflow
=============================================== =============================== ===========================================

A stopped job writes no output row. Key beats of a job that return after its
read error are not passed to the lanes. When a translator lookup fails more than
one check, the cause is taken in this order: PAGE_BOUND, FILL_READ,
ENTRY_INVALID, TENANT, POOL_BOUND. Because the descriptor check requires bt_length
to cover the context, PAGE_BOUND arises only on the append path. A job stopped
by an error may produce more than one fault record when several of its reads
fail together. Their order is free and the job still gets exactly one
completion record.

Whether a key plane past the one that pruned a sector is read depends on
timing. A test that injects a read error must therefore place it on a beat that
every schedule reads, such as a plane-0 key sector, a query row or a value
sector that holds a survivor.

An append header is malformed when head_dim is not 64 or 128, kv_base is not 4
KiB aligned, bt_base is not 64-byte aligned, token is 131,072 or more, or
``s_axis_tlast`` is not on the packet's last beat. A packet whose header fails
a field check is dropped and ends at its next tlast. A packet whose tlast comes
early is dropped and ends at that beat. A packet without tlast on its last beat
is dropped and the beats up to the next tlast are discarded. A packet dropped
after some of its writes were issued leaves the token's bytes unspecified, and
the host must send it again. An append write error does not drop the packet.
Its other writes complete, the bytes of the failed burst are unspecified, and
the packet produces one APPEND_WRITE record, for the first of its writes that
returned an error. A packet that both faults in translation and ends malformed
gives an APPEND_XLATE and then an APPEND_FORMAT record when the translation
fault comes first, and only the APPEND_FORMAT record otherwise. A dropped
packet's in-flight entry clears once the writes it issued have responded, at
once when it issued none. Every accepted header counts in APPEND_COUNT,
including those of dropped packets.

A queue stopped by an error takes no descriptor until the host clears
QCTRL.enable and sets it again. A failed completion record does not advance
CQ_TAIL and sets no completion cause.

========
Reset
========

The block has one clock domain and one reset, so a reset of the domain is a
reset of the whole block. Holding ``rst_n`` low for at least one clock cycle
clears all control state, abandons every transaction in flight and returns
every credit. While rst_n is low every valid and ready output is low, so no
port accepts a transfer, and ``irq`` is low. Registers return to the reset
values of the register map.

The memory system on the AXI ports must be reset with the block, because
transactions in flight are abandoned. The stream source must also restart at a
packet boundary, since the first beat accepted after reset is taken as a
header. RAM contents are not cleared, and no RAM word is read before it has
been written.

The first register access in the cycle after rst_n rises is served normally.
The append stream and the AXI masters may also transfer from that cycle.

=======================
Performance Counters
=======================

The performance counters are 32 bits wide and wrap. Writing 1 to PERF_CTRL bit
0 clears all of them. They are listed in the following table.

=== =================== =============================================================================
n   Name                Counts
=== =================== =============================================================================
0   KEY_CYCLES_P0       Cycles inside the key windows of the jobs on port 0, each cycle counted once
1   KEY_BEATS_P0        Read beats of any client accepted on port 0 in the cycles KEY_CYCLES_P0 counts
2   KEY_CYCLES_P1       As KEY_CYCLES_P0 for port 1, 0 in the small build
3   KEY_BEATS_P1        As KEY_BEATS_P0 for port 1, 0 in the small build
4   KEY_DATA_BEATS      Key beats taken by the lanes of all clusters
5   VALUE_BEATS         Value beats taken by the V units of all clusters
6   JOBS                Completion records whose write response is a success
7   UNDERFLOW           weight_underflow summed over jobs
8   DRAIN_CYCLES        For the latest quiesce, abort, fence or invalidate to complete, the cycles
                        from the last affected read's return to its done. For an invalidate it
                        counts from the command
9   VALUE_STALLS        Cycles in which the V unit held a ready weight tile and no value beat
10  DISCARD_BEATS       Lookahead key beats fetched for a sector whose pairs an earlier plane
                        had all pruned
11  XLATE_LOOKUPS       Lookups in the translation cache
12  XLATE_MISSES        Lookups counted by XLATE_LOOKUPS that missed in the cache
13  KEY_IDLE_AR_P0      Idle slots of port 0's key windows with ARVALID high and ARREADY low
14  KEY_IDLE_IDS_P0     Idle slots of port 0 with every read credit or every burst record in use
15  KEY_IDLE_ROB_P0     Idle slots of port 0 with a burst waiting for its reorder reservation
16  KEY_IDLE_XLATE_P0   Idle slots of port 0 with a burst waiting for a lookup, a fill or a replay
17  KEY_IDLE_NORUN_P0   Idle slots of port 0 with no request anywhere on the way to AR issue
18  KEY_IDLE_OTHER_P0   Idle slots of port 0 charged to none of the causes above
19  KEY_IDLE_AR_P1      As KEY_IDLE_AR_P0 for port 1, 0 in the small build
20  KEY_IDLE_IDS_P1     As KEY_IDLE_IDS_P0 for port 1, 0 in the small build
21  KEY_IDLE_ROB_P1     As KEY_IDLE_ROB_P0 for port 1, 0 in the small build
22  KEY_IDLE_XLATE_P1   As KEY_IDLE_XLATE_P0 for port 1, 0 in the small build
23  KEY_IDLE_NORUN_P1   As KEY_IDLE_NORUN_P0 for port 1, 0 in the small build
24  KEY_IDLE_OTHER_P1   As KEY_IDLE_OTHER_P0 for port 1, 0 in the small build
=== =================== =============================================================================

The key window of a job runs from the cycle in which the port accepts the
address of its first key burst (AR handshake) to the cycle in which the port
accepts its last key beat, both included. Where the windows of two clusters on
one port overlap, their union is counted. The counters advance at each key
beat by the cycles and beats since the previous one, so their values are exact
once a job's last key beat has been accepted, and the cycles that follow it
are never counted. Port use during the key phase is KEY_BEATS_P0 /
KEY_CYCLES_P0. Port use without the discarded lookahead beats is
(KEY_BEATS_P0 − DISCARD_BEATS) / KEY_CYCLES_P0 for a single job in the small
build.

Each read port keeps an issue backlog. The backlog gains the beat count of
every AR handshake and loses one every cycle, and it never goes below zero. A
cycle of a key window is an idle slot when the backlog, taken after the
cycle's own handshake, is zero. An idle slot is charged to the first cause
that holds AR issue, in the order of the counters 13 to 18. Over one key
window that begins with backlog B0 and ends with backlog B1, and in which I
beats are issued, the idle slots therefore add up to the window's cycles less
B0 + I − B1. The causes other than the AR stall are taken from the issue stage
one cycle before the slot, where a burst is taken that reaches AR in the slot.

An affected read of DRAIN_CYCLES is a read beat of a query, key or value
burst that returns on the bus to a job that has been stopped, or to a job on a
cluster that a settings fence waits for. The counter is overwritten by each
completing operation and counts from the request when no affected read
returned after it.

==========
Targets
==========

The block meets the targets of the requirements, given in the following table
with the make target that measures each one.

================= ===========================================================================
Measured by       Target
================= ===========================================================================
``make perf``     The read port carries data on at least 90% of cycles during the key phase
                  of a 4,096-token decode job with a group of 8, a 200-cycle memory model and
                  no backpressure (small build).
``make reconfig`` A quiesce or invalidate completes within 1,000 cycles after the last
                  affected read returns. Jobs on other queues finish bit-identical to an
                  undisturbed run.
``make test``     Scores and survivor sets match the bit-exact model exactly, and outputs are
                  within 1 BF16 ulp of it.
``make test``     Against float64 dense attention computed with NumPy, the error stays within
                  the analytic bound that the pruned probability mass sets for each case.
``make synth``    One clock near 384 MHz (2.604 ns) in ASAP7.
================= ===========================================================================
