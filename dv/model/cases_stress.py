#!/usr/bin/env python3
# ============================================================================
# cases_stress.py : crosses of sizes, timing, errors and control
# ============================================================================

import numpy as np

import bsk_append as ba
import bsk_model as bm
import cases_large as cl
import cases_reconfig as cr
import gen_cases as gc
from gen_cases import qreg

# ============================================================================
# Registers and fields
# ============================================================================

REG_SET_RDLIMIT  = 0x020
REG_SET_BURSTCAP = 0x024
REG_ACT_RDLIMIT  = 0x040
REG_ACT_BURSTCAP = 0x044
REG_APPEND_COUNT = 0x0C0

FLAG_LOOKAHEAD   = 0x1
FLAG_TENANT      = 0x2

CTRL_ENABLE      = 0x1
CTRL_QUIESCE     = 0x2
CTRL_ABORT       = 0x4

QS_BUSY          = 0x02
QS_QUIESCE_DONE  = 0x04
QS_ABORT_DONE    = 0x08
QS_STOPPED       = 0x10
QS_FENCE_WAIT    = 0x20

IRQ_QUEUE_IDLE   = 1 << 17

PERF_KEY_DATA    = 4
PERF_VALUE_BEATS = 5
PERF_JOBS        = 6
PERF_UNDERFLOW   = 7

DRAIN_LIMIT      = 1000
POOL             = 4096
INT12_MAX        = 2047
INT12_MIN        = -2048

# ============================================================================
# Helpers
# ============================================================================


def tile_sector(job, token):
    """Logical page and sector of a token."""
    tps = bm.tokens_per_sector(job.head_dim)
    return token // 64, (token % 64) // tps


def surviving_token(job, low, high):
    """A token in [low, high) that holds a survivor of some row."""
    result = bm.run_job(job)
    tokens = np.nonzero(result.survive.any(axis=0))[0]
    inside = [int(t) for t in tokens if low <= t < high]
    assert inside, (low, high)
    return inside[len(inside) // 2]


def swing(case, steps, latencies, bps, gap=(50, 600)):
    """Read latency and backpressure redrawn at random points while jobs
    run. In the large build each port gets its own latency."""
    rng = case.rng
    for _ in range(steps):
        if case.large:
            for port in (0, 1):
                case.cmd(f"CFG latency_p{port} {int(rng.choice(latencies))}")
        else:
            case.cmd(f"CFG latency {int(rng.choice(latencies))}")
        case.cmd(f"CFG bp {int(rng.choice(bps))}")
        case.cmd(f"WAIT {gap[0]} {gap[1]}")


def calm(case, latency=64):
    if case.large:
        case.cmd(f"CFG latency_p0 {latency}")
        case.cmd(f"CFG latency_p1 {latency}")
    case.cmd(f"CFG latency {latency}")
    case.cmd("CFG bp 0")


def extreme_job(case, head_dim, context_length, q_sign, top, bottom, offset, ls,
                group_size=None):
    """Rows of one sign at full scale. Token `top` holds the largest score
    and token `bottom` the smallest, and the rest lie between them."""
    rng = case.rng
    rows = group_size or case.group
    q = np.full((rows, head_dim), INT12_MAX if q_sign > 0 else INT12_MIN)
    tokens = (context_length + 63) // 64 * 64
    keys = rng.integers(-1500, 1500, size=(tokens, head_dim))
    keys[top] = INT12_MAX if q_sign > 0 else INT12_MIN
    keys[bottom] = INT12_MIN if q_sign > 0 else INT12_MAX
    return case.make_job(head_dim, rows, context_length, offset=offset, ls=ls, q=q,
                         keys=keys)


def check_totals(case, jobs, key_beats=False):
    """Counters summed over jobs that all completed OK, from a clear."""
    perf = gc.REG_PERF_BASE
    case.read(perf + 4 * PERF_JOBS, len(jobs))
    case.read(perf + 4 * PERF_VALUE_BEATS, sum(job.result.value_beats for job in jobs))
    case.read(perf + 4 * PERF_UNDERFLOW, sum(job.result.weight_underflow for job in jobs))
    if key_beats:
        case.read(perf + 4 * PERF_KEY_DATA,
                  sum(job.result.key_beats_no_pruning for job in jobs))


def score_span(job):
    result = bm.run_job(job)
    return int(result.scores.max()) - int(result.scores.min())

# ============================================================================
# Offsets and sizes
# ============================================================================


def case_offsets(case):
    """Offsets from 0 to 2^32 - 1 over score ranges near 2^30, with the
    final filter one unit either side of the smallest score, and all-negative
    scores where the threshold needs 34 bits."""
    gc.start(case)
    queue = case.add_queue(0, sq_size=32, cq_size=32)
    case.program_queue(queue)
    case.write(gc.REG_PERF_CTRL, 1)
    ls = gc.scale_for(2.0e7, 3.0)

    # random full-scale data at every offset class
    for offset in (0, 1, 1 << 29, (1 << 30) - 1, 1 << 30, 3 << 29, (1 << 31) - 1,
                   1 << 31, (1 << 31) + 1, (1 << 32) - 2, bm.OFFSET_MAX):
        q = case.rng.integers(INT12_MIN, INT12_MAX + 1, size=(case.group, 128))
        job = case.make_job(128, case.group, 300, offset=offset, ls=ls, q=q)
        case.place(queue, job)

    # smallest score exactly at, one above and one below the threshold
    for sign in (1, -1):
        probe = extreme_job(case, 128, 200, sign, 7, 150, 0, ls)
        span = score_span(probe)
        for offset in (span - 1, span, span + 1):
            job = extreme_job(case, 128, 200, sign, 7, 150, offset, ls)
            job.keys = probe.keys
            case.place(queue, job)

    # every score negative, so eta falls below -2^32
    for offset in ((1 << 31) + 1, (1 << 32) - 2):
        q = np.full((case.group, 64), INT12_MAX)
        keys = case.rng.integers(INT12_MIN, 0, size=(320, 64))
        job = case.make_job(64, case.group, 300, offset=offset, ls=ls, q=q, keys=keys)
        assert bm.run_job(job).scores.max() < 0
        case.place(queue, job)

    # all scores equal at both ends of the offset range
    key_row = case.rng.integers(INT12_MIN, INT12_MAX + 1, size=(1, 64))
    for offset in (0, bm.OFFSET_MAX):
        q = case.rng.integers(INT12_MIN, INT12_MAX + 1, size=(case.group, 64))
        job = case.make_job(64, case.group, 257, offset=offset, ls=(65535, 0), q=q,
                            keys=np.repeat(key_row, 320, axis=0))
        case.place(queue, job)

    case.doorbell(queue)
    case.wait_records(queue)
    check_totals(case, queue.jobs)
    gc.finish(case)


def case_row_mix(case):
    """One group holding an all-zero row, rows at both ends of the INT12
    range, a row with one non-zero element and a row that sees only token
    0, at offsets 0 and 1 and with a logit scale of 0, so that rows prune
    very differently within one job."""
    gc.start(case)
    queue = case.add_queue(0, sq_size=16, cq_size=16)
    case.program_queue(queue)
    rng = case.rng
    for head_dim in (64, 128):
        for offset, ls in ((0, (46341, 20)), (1, (65535, 12)), (0, (0, 0)), (5, (0, 0))):
            q = rng.integers(-300, 300, size=(case.group, head_dim))
            q[0] = 0
            q[1] = INT12_MAX
            q[2] = INT12_MIN
            q[3] = 0
            q[3, int(rng.integers(0, head_dim))] = INT12_MIN
            ctx = int(rng.integers(300, 700))
            positions = [ctx - 1] * case.group
            positions[4] = 0
            positions[5] = 255
            keys = rng.integers(-64, 64, size=((ctx + 63) // 64 * 64, head_dim))
            job = case.make_job(head_dim, case.group, ctx, positions=positions, offset=offset,
                                ls=ls, q=q, keys=keys)
            case.place(queue, job)
    case.doorbell(queue)
    case.wait_records(queue)
    gc.finish(case)


def case_reserved_bits(case):
    """Descriptors with every reserved bit of the tenant and logit-scale
    words set at random, under the tenant check, at several scales. The
    block must take only the defined fields."""
    gc.start(case)
    queue = case.add_queue(0, sq_size=16, cq_size=16)
    case.program_queue(queue)
    rng = case.rng
    for head_dim, ls in ((128, (46341, 20)), (64, (65535, 0)), (128, (1, 63)),
                         (64, (30000, 17)), (128, (0, 5))):
        job = gc.random_job(case, head_dim, 8, int(rng.integers(100, 600)), bits=10)
        job.ls_mant, job.ls_shift = ls
        job.tenant = int(rng.integers(0, 256))
        case.place(queue, job)
        slot = queue.sq_base + 128 * job.sq_index
        tenant_word = job.tenant | (int(rng.integers(1, 1 << 24)) << 8)
        scale_word = ls[0] | (ls[1] << 16) | (int(rng.integers(1, 1 << 10)) << 22)
        case.mem.write(slot + 0x0C, gc.u32(tenant_word))
        case.mem.write(slot + 0x14, gc.u32(scale_word))
    case.doorbell(queue)
    case.wait_records(queue)
    gc.finish(case)


def case_sizes(case):
    """The smallest and largest shapes: one token with one row and with a
    full group, contexts that end on a page, a tile and two tiles, rows that
    see only token 0, and rows on both sides of a tile boundary."""
    gc.start(case)
    gc.lookahead_off(case)
    full = case.group
    queue = case.add_queue(0, sq_size=32, cq_size=32)
    case.program_queue(queue)
    shapes = (
        (64, 1, 1, None),
        (128, 1, 1, None),
        (64, full, 1, None),
        (128, full, 1, None),
        (64, 1, 64, None),
        (128, full, 256, [0, 255, 128, 1, 254, 64, 63, 200]),
        (64, full, 512, [511, 255, 256, 0, 257, 510, 1, 384]),
        (128, full, 768, [0] * 7 + [767]),
        (64, 1, 1024, None),
    )
    for head_dim, rows, ctx, positions in shapes:
        job = gc.random_job(case, head_dim, rows, ctx, positions=positions)
        case.place(queue, job, compare_key_beats=True)

    # the same shapes with pruning and lookahead back on
    case.write(gc.REG_SET_FLAGS, FLAG_LOOKAHEAD | FLAG_TENANT)
    case.write(gc.REG_PERF_CTRL, 1)
    case.doorbell(queue)
    case.wait_records(queue)
    check_totals(case, list(queue.jobs), key_beats=True)
    case.commit()
    for head_dim, rows, ctx, positions in shapes:
        case.place(queue, gc.random_job(case, head_dim, rows, ctx, bits=6,
                                        positions=positions))
    case.doorbell(queue)
    case.wait_records(queue)
    gc.finish(case)


def case_max_context(case):
    """One job of 131,072 tokens, the largest context, with rows that end
    at token 0, at tile boundaries and at the last token."""
    gc.start(case, latency=100, timeout=100000000)
    queue = case.add_queue(0)
    case.program_queue(queue)
    last = bm.MAX_CONTEXT - 1
    positions = [last, 0, 255, 256, 65535, 65536, last - 1, 100000]
    job = gc.random_job(case, 64, case.group, bm.MAX_CONTEXT, bits=8, positions=positions)
    case.place(queue, job)
    case.doorbell(queue)
    case.wait_records(queue, limit=100000000)
    gc.finish(case)

# ============================================================================
# Memory timing
# ============================================================================


def case_latency_swing(case):
    """Read latency redrawn between 1 and 700 cycles every few hundred
    cycles while pruning jobs run, so bursts of different IDs overtake each
    other across whole tiles."""
    gc.start(case, latency=1)
    queues = [case.add_queue(q, sq_size=8, cq_size=8) for q in (0, 2, 5)]
    for queue in queues:
        case.program_queue(queue)
    shapes = ((128, 2500, 10), (64, 1800, 12), (128, 1100, 6), (64, 700, 14))
    jobs = []
    for n, queue in enumerate(queues):
        for head_dim, ctx, bits in shapes[n:n + 2]:
            job = gc.random_job(case, head_dim, 8, ctx, bits=bits)
            case.place(queue, job)
            jobs.append(job)
    for job in jobs:
        case.cmd(f"KV_REGION {job.desc['kv_base']:x} {192 * job.head_dim} {POOL}")
    case.write(gc.REG_PERF_CTRL, 1)
    for queue in queues:
        case.doorbell(queue)
    swing(case, 160, (1, 1, 2, 5, 40, 300, 500, 700), (0, 0, 10, 50))
    calm(case)
    for queue in queues:
        case.wait_records(queue)
    case.cmd("BUS_COUNTERS")
    gc.finish(case)


def case_write_backpressure(case):
    """Output rows, records and append writes while AWREADY and WREADY drop
    in long stretches, write responses are held and every channel, the
    stream included, sees random backpressure."""
    gc.setup_faults(case, 8)
    rng = case.rng
    queues = [case.add_queue(q, sq_size=8, cq_size=8) for q in (1, 3, 6)]
    for queue in queues:
        case.program_queue(queue)
    sequence = cr.Sequence(case, 128, 3)
    jobs = []
    for n, queue in enumerate(queues):
        for head_dim, ctx in ((128, 400 + 50 * n), (64, 300)):
            job = gc.random_job(case, head_dim, 8, ctx)
            case.place(queue, job)
            jobs.append(job)
    tokens = list(range(150, 162))
    rows = 2 * 128 * case.group
    case.cmd("CFG bp 40")
    for queue in queues:
        case.doorbell(queue)

    # appends and write stalls interleaved, stalls on past the last packet
    for n in range(40):
        if n < len(tokens):
            cr.stream(case, sequence.append(case, tokens[n])[1])
        case.cmd("CFG wstall 1")
        case.cmd(f"WAIT {int(rng.integers(100, 900))}")
        case.cmd("CFG wstall 0")
        if n % 3 == 1:
            out = jobs[int(rng.integers(0, len(jobs)))].desc["out_base"]
            case.cmd(f"HOLD_WR {out:x} {rows} {int(rng.integers(200, 1500))}")
        case.cmd(f"WAIT {int(rng.integers(20, 300))}")
    case.cmd("STREAM_IDLE 40000")

    # a fenced job reads every appended token
    final = sequence.job(case, tokens[-1] + 1, bits=10)
    sequence.place(case, queues[0], final, fence=len(tokens))
    case.doorbell(queues[0])
    case.cmd("WAIT 2000")
    case.cmd("CFG bp 0")
    for queue in queues:
        case.wait_records(queue)
    case.read(REG_APPEND_COUNT, len(tokens))
    case.read(gc.REG_FAULT_TAIL, 0)
    cr.finalize(case, sequence)
    gc.finish(case)

def forked(case, parent, shared, pages):
    """A table that maps the parent's first pages to the same physical
    pages and the rest to pages of its own."""
    ppns = list(parent.ppns[:shared])
    taken = set(parent.ppns)
    while len(ppns) < pages:
        ppn = int(case.rng.integers(0, POOL))
        if ppn not in taken:
            taken.add(ppn)
            ppns.append(ppn)
    child = cr.Sequence(case, parent.head_dim, pages, tenant=parent.tenant, ppns=ppns,
                        kv_base=parent.kv_base)
    rows = slice(0, 64 * shared)
    child.keys[rows] = parent.keys[rows]
    child.values[rows] = parent.values[rows]
    child.initial = (child.keys.copy(), child.values.copy())
    return child


def case_xlate_thrash(case):
    """Jobs of up to 10,240 tokens on four queues over three tables of 100
    to 160 pages, one of them a fork that shares 80 pages with another, so
    the 64-entry translation cache misses all the time and jobs on several
    clusters fill the same lines. Latency and backpressure swing
    throughout."""
    gc.start(case, latency=40)
    rng = case.rng
    queues = [case.add_queue(q, sq_size=8, cq_size=8) for q in (0, 1, 2, 3)]
    for queue in queues:
        case.program_queue(queue)
    first = cr.Sequence(case, 64, 160)
    second = cr.Sequence(case, 128, 100)
    fork = forked(case, first, 80, 120)
    sources = (first, second, fork)
    for n, queue in enumerate(queues):
        for m in range(2):
            sequence = sources[(n + m) % 3]
            pages = len(sequence.ppns)
            ctx = int(rng.integers(pages * 64 // 2, pages * 64 + 1))
            positions = None
            if m:
                positions = sorted(int(p) for p in rng.integers(0, ctx, size=8))
                positions[-1] = ctx - 1
            job = sequence.job(case, ctx, group_size=8, positions=positions,
                               bits=float(rng.uniform(8, 13)))
            sequence.place(case, queue, job, cluster=None)
        case.doorbell(queue)
    swing(case, 120, (1, 5, 40, 120, 300, 600), (0, 10, 30, 60), gap=(200, 1500))
    calm(case)
    for queue in queues:
        case.wait_records(queue)
    cr.finalize(case, *sources)
    gc.finish(case)

# ============================================================================
# Read errors in the middle of a tile
# ============================================================================


def case_mid_tile_errors(case):
    """SLVERR and DECERR on a plane-0 key sector, a value sector of a
    survivor and a block-table line in the middle tile of a job, and on a
    descriptor beat while another queue's job is in its middle tile. A
    400-cycle memory with backpressure reorders the surrounding beats, and
    each queue's next job runs to the model."""
    gc.setup_faults(case, 16)
    case.cmd("CFG latency 200")
    case.cmd("CFG bp 30")
    rng = case.rng
    work = case.add_queue(0, sq_size=8, cq_size=8)
    other = case.add_queue(4, sq_size=8, cq_size=8)
    stopped = case.add_queue(7, sq_size=4, cq_size=4)
    for queue in (work, other, stopped):
        case.program_queue(queue)
    fault = 0

    # key plane 0 in tile 1, then a good job
    job = gc.random_job(case, 128, 8, 3 * 256 - 10, bits=8)
    case.place(work, job, status=bm.ST_READ_ERROR, partial=True)
    lp, sector = tile_sector(job, 256 + 130)
    address = gc.Case.key_addr(job, lp, 0, sector)
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_SLVERR}")
    case.expect_fault(fault, job.tag, gc.FC_KEY_READ, 0, gc.FS_FETCH, address=address,
                      lpage=lp, entry=0)
    fault += 1
    case.place(work, gc.random_job(case, 64, 8, 600, bits=10))
    case.doorbell(work)
    case.wait_records(work)
    case.cmd("ERR_CLEAR")

    # value sector of a survivor in tile 1
    job = gc.random_job(case, 64, 8, 3 * 256, bits=9)
    token = surviving_token(job, 256 + 64, 512 - 64)
    lp, sector = tile_sector(job, token)
    case.place(work, job, status=bm.ST_READ_ERROR, partial=True)
    plane = int(rng.integers(1, 12))
    address = gc.Case.value_addr(job, lp, plane, sector)
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_DECERR}")
    case.expect_fault(fault, job.tag, gc.FC_VALUE_READ, 0, gc.FS_FETCH, address=address,
                      lpage=lp, entry=0)
    fault += 1
    case.place(work, gc.random_job(case, 128, 8, 500, bits=10))
    case.doorbell(work)
    case.wait_records(work)
    case.cmd("ERR_CLEAR")

    # block-table line of pages 16 to 31, tiles 4 to 7 of a 10-tile job
    job = gc.random_job(case, 64, 8, 10 * 256, bits=10)
    case.place(other, job, status=bm.ST_FAULT, partial=True)
    address = job.desc["bt_base"] + 64
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_DECERR}")
    case.expect_fault(fault, job.tag, gc.FC_FILL_READ, 4, gc.FS_XLATE, address=address)
    fault += 1
    case.place(other, gc.random_job(case, 64, 8, 10 * 256, bits=10))
    case.doorbell(other)
    case.wait_records(other)
    case.cmd("ERR_CLEAR")

    # descriptor beat of queue 7 while queue 0 runs its middle tile
    long_job = gc.random_job(case, 128, 8, 3 * 256, bits=12)
    case.place(work, long_job)
    case.place(stopped, gc.random_job(case, 64, 4, 100, bits=10), record=False,
               outputs=False)
    case.surv_jobs.pop()
    address = stopped.sq_base + 64
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_SLVERR}")
    lp, sector = tile_sector(long_job, 256 + 128)
    case.doorbell(work)
    case.cmd(f"WAIT_AR {gc.Case.key_addr(long_job, lp, 0, sector):x} 64 400000")
    case.doorbell(stopped)
    case.poll(qreg(7, gc.Q_STATUS), QS_STOPPED | QS_BUSY, QS_STOPPED, 200000)
    case.expect_fault(fault, 0, gc.FC_DESC_READ, 7, gc.FS_CMD, address=address, lpage=0,
                      entry=0, cluster=0xFF)
    fault += 1
    case.wait_records(work)
    case.read(qreg(7, gc.Q_SQ_HEAD), 0)
    case.read(qreg(7, gc.Q_CQ_TAIL), 0)
    case.read(gc.REG_ERROR, 1 << 15, 1 << 15)
    case.read(gc.REG_FAULT_TAIL, fault)
    calm(case)
    gc.finish(case)

def case_burst_edge_errors(case):
    """Errors on the first and the last beat of full key and value bursts:
    beat 15 of a 16-sector key plane at H = 128, beat 0 of a plane, and
    plane 11, the last beat of a value sector. Each fault record names the
    failing beat, and the next job of the queue runs to the model."""
    gc.setup_faults(case, 8)
    gc.lookahead_off(case)
    queue = case.add_queue(1, sq_size=16, cq_size=16)
    case.program_queue(queue)
    fault = 0
    for kind, head_dim, plane, sector, resp in (("key", 128, 0, 15, gc.AXI_SLVERR),
                                                ("key", 128, 0, 0, gc.AXI_DECERR),
                                                ("key", 64, 5, 7, gc.AXI_SLVERR),
                                                ("value", 128, 11, 9, gc.AXI_DECERR),
                                                ("value", 64, 0, 3, gc.AXI_SLVERR)):
        job = gc.random_job(case, head_dim, 8, 4 * 64)
        case.place(queue, job, status=bm.ST_READ_ERROR, partial=True)
        if kind == "key":
            address = gc.Case.key_addr(job, 2, plane, sector)
            cause = gc.FC_KEY_READ
        else:
            address = gc.Case.value_addr(job, 2, plane, sector)
            cause = gc.FC_VALUE_READ
        case.cmd(f"ERR_RD {address:x} 64 {resp}")
        case.expect_fault(fault, job.tag, cause, queue.index, gc.FS_FETCH, address=address,
                          lpage=2, entry=0)
        fault += 1
        case.place(queue, gc.random_job(case, head_dim, 8, 4 * 64), compare_key_beats=True)
        case.doorbell(queue)
        case.wait_records(queue)
        case.cmd("ERR_CLEAR")
    case.read(gc.REG_FAULT_TAIL, fault)
    gc.finish(case)

# ============================================================================
# Control requests and appends
# ============================================================================


def header_then_body(case, beats, wait=1500):
    """The header beat alone, accepted, and the rest of the packet later."""
    cr.stream(case, beats[:1])
    case.cmd("STREAM_IDLE 20000")
    case.cmd(f"WAIT {wait}")


def stop_queue(case, queue, job, request, done, limit=5000):
    q = queue.index
    kind = "abort" if request == CTRL_ABORT else "quiesce"
    cr.drained(case, cr.job_regions(job))
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | request)
    case.poll(qreg(q, gc.Q_STATUS), done, done, limit)
    case.cmd(f"RDRAIN {kind} {DRAIN_LIMIT}")
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, limit)


def resume_queue(case, queue, done):
    case.write(qreg(queue.index, gc.Q_STATUS), done)
    case.write(qreg(queue.index, gc.Q_CTRL), CTRL_ENABLE)


def case_quiesce_mid_packet(case):
    """A quiesce, then an abort, while an append packet has had its header
    accepted and the rest of its beats are withheld by the source. The
    packet's token shares a sector with the job's last tokens, so the job's
    runs are held. The packet is then finished, the quiesced job runs again
    and a job whose fence is met by a bare header reads the new token."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(2, sq_size=8, cq_size=8)
    case.program_queue(queue)
    q = queue.index
    sequence = cr.Sequence(case, 128, 4)

    # quiesce with the header of token 203 accepted
    job = sequence.job(case, 202)
    sequence.place(case, queue, job, restart=True)
    _, beats = sequence.append(case, 203)
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {job.desc['kv_base']:x} {POOL * 192 * 128} 40000")
    sequence.hazard(case, 203)
    header_then_body(case, beats)
    case.read(qreg(q, gc.Q_STATUS), QS_BUSY, QS_BUSY)
    stop_queue(case, queue, job, CTRL_QUIESCE, QS_QUIESCE_DONE)
    case.read(qreg(q, gc.Q_SQ_HEAD), 0)
    case.read(qreg(q, gc.Q_CQ_TAIL), 0)
    cr.stream(case, beats[1:])
    case.cmd("STREAM_IDLE 20000")
    case.cmd("WAIT 1000")
    case.cmd("HAZARD_DONE")
    resume_queue(case, queue, QS_QUIESCE_DONE)
    case.wait_records(queue)

    # abort with the header of token 207 accepted
    job = sequence.job(case, 206)
    sequence.place(case, queue, job, status=bm.ST_ABORTED, partial=True)
    _, beats = sequence.append(case, 207)
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {job.desc['q_base']:x} 64 40000")
    case.cmd("WAIT 300")
    sequence.hazard(case, 207)
    header_then_body(case, beats)
    stop_queue(case, queue, job, CTRL_ABORT, QS_ABORT_DONE)
    case.read(qreg(q, gc.Q_SQ_HEAD), 2)
    case.read(qreg(q, gc.Q_CQ_TAIL), 2)
    cr.stream(case, beats[1:])
    case.cmd("STREAM_IDLE 20000")
    case.cmd("WAIT 1000")
    case.cmd("HAZARD_DONE")
    resume_queue(case, queue, QS_ABORT_DONE)

    # a fence met by the header alone, the body streamed after dispatch
    _, beats = sequence.append(case, 210)
    fenced = sequence.job(case, 211, bits=10)
    sequence.place(case, queue, fenced, fence=3)
    case.doorbell(queue)
    case.poll(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
    sequence.hazard(case, 210)
    header_then_body(case, beats)
    case.read(qreg(q, gc.Q_STATUS), QS_BUSY, QS_BUSY | QS_FENCE_WAIT)
    case.read(qreg(q, gc.Q_CQ_TAIL), 2)
    cr.stream(case, beats[1:])
    case.cmd("STREAM_IDLE 20000")
    case.wait_records(queue)
    case.cmd("HAZARD_DONE")
    case.read(REG_APPEND_COUNT, 3)
    case.read(gc.REG_FAULT_TAIL, 0)
    cr.finalize(case, sequence)
    gc.finish(case)


def post(case, queue, job):
    """The host writes a descriptor into a reused ring slot before the
    doorbell, so the memory image need not hold it."""
    slot = queue.sq_base + 128 * job.sq_index
    data = case.mem.read(slot, 128)
    for word in range(32):
        value = int.from_bytes(data[4 * word:4 * word + 4], "little")
        case.cmd(f"MEMW {slot + 4 * word:x} {value:08x}")


def case_header_race(case):
    """A packet's header is accepted 0 to 9 cycles after a job's first key
    read, while the job's plane-0 runs are still being issued. The token
    shares a sector of the job's last page with tokens the job sees, so no
    read of that sector may be accepted from the header's cycle until the
    sector's write response."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(1, sq_size=16, cq_size=16)
    case.program_queue(queue)
    sequences = []
    for delay in range(10):
        sequence = cr.Sequence(case, 128, 4)
        sequences.append(sequence)
        job = sequence.job(case, 202)
        sequence.place(case, queue, job)
        _, beats = sequence.append(case, 203)
        case.doorbell(queue)
        case.cmd(f"WAIT_AR {job.desc['kv_base']:x} {POOL * 192 * 128} 40000")
        if delay:
            case.cmd(f"WAIT {delay}")
        sequence.hazard(case, 203)
        cr.stream(case, beats)
        case.cmd("STREAM_IDLE 20000")
        case.wait_records(queue)
        case.cmd("WAIT 200")
        case.cmd("HAZARD_DONE")
    case.read(REG_APPEND_COUNT, 10)
    cr.finalize(case, *sequences)
    gc.finish(case)


def case_header_at_clear(case):
    """A job's runs wait behind a packet whose write responses are held for
    1,500 cycles. A second packet for the same sector is accepted at 17
    points around the first packet's last response, so the entry that holds
    the runs clears as the next one registers. No read of the sector may be
    accepted from the second header to its write response."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(1, sq_size=32, cq_size=32)
    case.program_queue(queue)
    sequences = []
    hold = 1500
    for delay in range(-8, 9):
        sequence = cr.Sequence(case, 128, 4)
        sequences.append(sequence)
        job = sequence.job(case, 202)
        sequence.place(case, queue, job)
        _, first = sequence.append(case, 203)
        _, second = sequence.append(case, 202)
        page, size = sequence.page(3)
        last_key = ba.key_sector(sequence.kv_base, sequence.ppns[3], 128, 11, 2)
        case.doorbell(queue)
        case.cmd(f"WAIT_AR {job.desc['kv_base']:x} {POOL * 192 * 128} 40000")
        case.cmd("WAIT 300")
        case.cmd(f"HOLD_WR {page:x} {size} {hold}")
        cr.stream(case, first)
        case.cmd(f"WAIT_AW {last_key:x} 64 40000")
        case.cmd(f"WAIT {hold + delay - 4}")
        sequence.hazard(case, 202)
        cr.stream(case, second)
        case.cmd("STREAM_IDLE 20000")
        case.wait_records(queue)
        case.cmd("WAIT 200")
        case.cmd("HAZARD_DONE")
        case.cmd("RELEASE_WR")
    case.read(REG_APPEND_COUNT, 2 * len(sequences))
    cr.finalize(case, *sequences)
    gc.finish(case)


def case_header_race_values(case):
    """As the key race, in the value phase. The header is accepted 0 to 15
    cycles after the first value read of the job's last page, and the
    token shares a value sector with tokens that survive, because nothing
    is pruned."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(3, sq_size=32, cq_size=32)
    case.program_queue(queue)
    sequences = []
    for delay in range(16):
        sequence = cr.Sequence(case, 64, 3)
        sequences.append(sequence)
        job = sequence.job(case, 170)
        sequence.place(case, queue, job)
        _, beats = sequence.append(case, 171)
        base, size = sequence.page(2)
        case.doorbell(queue)
        case.cmd(f"WAIT_AR {base + 96 * 64:x} {size - 96 * 64} 40000")
        if delay:
            case.cmd(f"WAIT {delay}")
        sequence.hazard(case, 171)
        cr.stream(case, beats)
        case.cmd("STREAM_IDLE 20000")
        case.wait_records(queue)
        case.cmd("WAIT 200")
        case.cmd("HAZARD_DONE")
    case.read(REG_APPEND_COUNT, 16)
    cr.finalize(case, *sequences)
    gc.finish(case)


def case_header_race_planes(case):
    """As the key race, at later planes with lookahead on. The header is
    accepted 0 to 9 cycles after the first read of plane 1, 4 or 8 of the
    job's last page."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(1, sq_size=32, cq_size=32)
    case.program_queue(queue)
    sequences = []
    for plane in (1, 4, 8):
        for delay in range(10):
            sequence = cr.Sequence(case, 128, 4)
            sequences.append(sequence)
            job = sequence.job(case, 202)
            sequence.place(case, queue, job)
            _, beats = sequence.append(case, 203)
            base, _ = sequence.page(3)
            case.doorbell(queue)
            case.cmd(f"WAIT_AR {base + plane * 8 * 128:x} {8 * 128} 40000")
            if delay:
                case.cmd(f"WAIT {delay}")
            sequence.hazard(case, 203)
            cr.stream(case, beats)
            case.cmd("STREAM_IDLE 20000")
            case.wait_records(queue)
            case.cmd("WAIT 200")
            case.cmd("HAZARD_DONE")
    case.read(REG_APPEND_COUNT, len(sequences))
    cr.finalize(case, *sequences)
    gc.finish(case)


def case_fence_met_quiesce(case):
    """A quiesce written from 3 cycles before to 12 cycles after the header
    that meets a parked job's fence, so it finds the job parked, being
    dispatched or reading. The job stays in its ring with no record and
    runs to the model once the queue is resumed."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(5, sq_size=32, cq_size=32)
    case.program_queue(queue)
    q = queue.index
    sequence = cr.Sequence(case, 64, 4)
    for step, delay in enumerate(range(-3, 13)):
        token = 100 + 2 * step
        _, beats = sequence.append(case, token)
        job = sequence.job(case, token + 1, bits=10)
        sequence.place(case, queue, job, fence=step + 1, restart=True)
        case.doorbell(queue)
        case.poll(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
        cr.drained(case, cr.job_regions(job))
        if delay < 0:
            case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
            if delay < -1:
                case.cmd(f"WAIT {-delay - 1}")
            cr.stream(case, beats)
        else:
            cr.stream(case, beats)
            case.cmd("STREAM_IDLE 20000")
            if delay:
                case.cmd(f"WAIT {delay}")
            case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
        case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 5000)
        case.cmd(f"RDRAIN quiesce {DRAIN_LIMIT}")
        case.poll(qreg(q, gc.Q_STATUS), QS_BUSY | QS_FENCE_WAIT, 0, 5000)
        case.read(qreg(q, gc.Q_SQ_HEAD), step)
        case.read(qreg(q, gc.Q_CQ_TAIL), step)
        case.cmd("STREAM_IDLE 20000")
        resume_queue(case, queue, QS_QUIESCE_DONE)
        case.wait_records(queue)
    case.read(REG_APPEND_COUNT, 16)
    case.read(gc.REG_FAULT_TAIL, 0)
    cr.finalize(case, sequence)
    gc.finish(case)


def case_abort_error_sweep(case):
    """An abort written 40 to 100 cycles after the address of a plane-0 key
    read that returns SLVERR, so the two meet in either order. The job
    retires once, READ_ERROR or ABORTED (the status byte is not compared),
    the abort completes, SQ_HEAD advances and the next job runs to the
    model."""
    gc.start(case)
    gc.lookahead_off(case)
    queue = case.add_queue(0, sq_size=64, cq_size=64)
    case.program_queue(queue)
    q = queue.index
    for step, delay in enumerate(range(40, 104, 4)):
        job = gc.random_job(case, 128, 8, 300)
        case.place(queue, job, status=bm.ST_ABORTED, partial=True)
        record = queue.cq_base + 32 * (queue.cq_index - 1)
        for n, (where, data, mask) in enumerate(case.expect):
            if where == record:
                mask = bytearray(mask)
                mask[4] = 0
                case.expect[n] = (where, data, bytes(mask))
        address = gc.Case.key_addr(job, 2, 0, 6)
        case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_SLVERR}")
        case.doorbell(queue)
        case.cmd(f"WAIT_AR {address:x} 64 40000")
        case.cmd(f"WAIT {delay}")
        case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
        case.poll(qreg(q, gc.Q_STATUS), QS_ABORT_DONE, QS_ABORT_DONE, 5000)
        case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 5000)
        case.read(qreg(q, gc.Q_SQ_HEAD), 2 * step + 1)
        case.read(qreg(q, gc.Q_CQ_TAIL), 2 * step + 1)
        case.cmd("ERR_CLEAR")
        resume_queue(case, queue, QS_ABORT_DONE)
        case.place(queue, gc.random_job(case, 64, 8, 200, bits=10))
        case.doorbell(queue)
        case.wait_records(queue)
    gc.finish(case)


def case_fence_held_run(case):
    """Cluster 0 is fenced while its job's runs are held behind a packet
    whose write responses are held. The fence completes without the writes,
    the job starts again on another cluster and finishes once they
    respond."""
    gc.start(case)
    queue = case.add_queue(0, sq_size=8, cq_size=8)
    case.program_queue(queue)
    sequence = cr.Sequence(case, 128, 4)
    job = sequence.job(case, 202)
    sequence.place(case, queue, job, restart=True, cluster=None)
    _, beats = sequence.append(case, 203)
    page, size = sequence.page(3)
    case.cmd(f"HOLD_WR {page:x} {size} 0")
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {job.desc['kv_base']:x} {POOL * 192 * 128} 40000")
    case.cmd("WAIT 400")
    cr.stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    case.cmd("WAIT 1500")
    case.read(qreg(0, gc.Q_STATUS), QS_BUSY, QS_BUSY)
    cl.fence(case, 0x1, 5000)
    case.cmd("WAIT 1500")
    case.read(qreg(0, gc.Q_CQ_TAIL), 0)
    case.cmd("RELEASE_WR")
    case.wait_records(queue)
    cl.unfence(case)
    later = sequence.job(case, 204, bits=10)
    sequence.place(case, queue, later, fence=1)
    case.doorbell(queue)
    case.wait_records(queue)
    cr.finalize(case, sequence)
    gc.finish(case)


def case_malformed_held(case):
    """A job's runs wait behind a packet for a token in its last sector,
    and the packet turns out malformed: no tlast on its last beat with the
    rest of the stream withheld, tlast on beat 4 of 9, and tlast on the
    header. The dropped packet must release the runs at once, its token's
    bytes stay as they were, and a good packet and a fenced job follow."""
    gc.setup_faults(case, 16)
    queue = case.add_queue(0, sq_size=8, cq_size=8)
    case.program_queue(queue)
    sequences = []
    faults = []
    for cut in (None, 4, 1):
        sequence = cr.Sequence(case, 128, 4)
        sequences.append(sequence)
        job = sequence.job(case, 202)
        sequence.place(case, queue, job)
        header, beats = sequence.append(case, 203, write=False)
        if cut is None:
            beats[-1] = (beats[-1][0], False)
        else:
            beats = beats[:cut]
            beats[-1] = (beats[-1][0], True)
        case.doorbell(queue)
        case.cmd(f"WAIT_AR {job.desc['kv_base']:x} {POOL * 192 * 128} 40000")
        case.cmd("WAIT 300")
        cr.stream(case, beats)
        case.cmd("STREAM_IDLE 20000")
        case.wait_records(queue, limit=40000)
        if cut is None:
            filler = bytes(case.rng.integers(0, 256, 64, dtype=np.uint8))
            cr.stream(case, [(filler, False), (filler, True)])
            case.cmd("STREAM_IDLE 20000")
        cr.pace(case)
        faults.append(header)
        sequence.untouched.append(203)

    last = sequences[-1]
    last.untouched.clear()
    _, beats = last.append(case, 203)
    cr.stream(case, beats)
    fenced = last.job(case, 204, bits=10)
    last.place(case, queue, fenced, fence=4)
    case.doorbell(queue)
    case.wait_records(queue)
    case.cmd("HEADERS 4")
    case.read(REG_APPEND_COUNT, 4)
    case.read(gc.REG_FAULT_TAIL, 3)
    for index, header in enumerate(faults):
        cr.expect_append_fault(case, index, header, ba.FC_APPEND_FORMAT, address=0)
    cr.finalize(case, *sequences)
    gc.finish(case)


def case_reset_in_flight(case):
    """A reset while a job's runs wait behind a packet whose body is
    withheld, another job is parked on its fence, a commit is pending and an
    invalidate has been started. Every register returns to its reset value,
    and after the host moves a table entry during the reset, the next job
    never reads the old page, so no translation survives the reset."""
    gc.setup_faults(case, 8)
    first = case.add_queue(0)
    second = case.add_queue(1)
    case.program_queue(first)
    case.program_queue(second)
    sequence = cr.Sequence(case, 64, 4)
    held = sequence.job(case, 250)
    sequence.place(case, first, held, status=bm.ST_ABORTED, partial=True, record=False,
                   outputs=False)
    parked = sequence.job(case, 100)
    sequence.place(case, second, parked, fence=5, status=bm.ST_ABORTED, record=False,
                   outputs=False)
    _, beats = sequence.append(case, 251, write=False)

    # everything in flight, then reset
    case.doorbell(first)
    case.doorbell(second)
    case.cmd(f"WAIT_AR {held.desc['kv_base']:x} {POOL * 192 * 64} 40000")
    case.cmd("WAIT 300")
    cr.stream(case, beats[:1])
    case.cmd("STREAM_IDLE 20000")
    case.write(gc.REG_SET_FLAGS, 0)
    case.write(gc.REG_SET_COMMIT, 1)
    case.write(cr.REG_INV_CMD, cr.INV_ALL)
    case.read(gc.REG_SET_COMMIT, 1, 1)
    case.read(qreg(1, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT)
    case.read(qreg(0, gc.Q_CQ_TAIL), 0)
    case.cmd("RESET 2")

    # reset values
    for register, value in ((gc.REG_SET_COMMIT, 0), (cr.REG_INV_CMD, 0),
                            (gc.REG_SET_FLAGS, 0x3), (gc.REG_ACT_FLAGS, 0x3),
                            (REG_APPEND_COUNT, 0), (gc.REG_IRQ_CAUSE, 0),
                            (gc.REG_FAULT_SIZE, 0), (gc.REG_FAULT_TAIL, 0),
                            (gc.REG_ERROR, 0)):
        case.read(register, value)
    for q in (0, 1):
        for offset in (gc.Q_CTRL, gc.Q_STATUS, gc.Q_SQ_SIZE, gc.Q_SQ_HEAD, gc.Q_CQ_TAIL):
            case.read(qreg(q, offset), 0)
    case.cmd("RELEASE_RD")
    case.cmd("RELEASE_WR")

    # entry 3 moved while in reset, then new rings and jobs
    moved = cr.unused_ppn(case, sequence)
    fresh = cr.remapped(case, sequence, 3, moved)
    case.cmd(f"MEMW {sequence.bt_base + 12:x} {ba.entry_word(moved, sequence.tenant):08x}")
    old_page, old_size = sequence.page(3)
    case.cmd(f"FORBID_RD {old_page:x} {old_size}")
    case.write(gc.REG_IRQ_ENABLE, 0x3FFFF)
    case.fault_ring(8)
    queue = case.add_queue(0)
    case.program_queue(queue)
    job = fresh.job(case, 250, bits=10)
    fresh.place(case, queue, job)
    _, beats = fresh.append(case, 251)
    fenced = fresh.job(case, 252, bits=10)
    fresh.place(case, queue, fenced, fence=1)
    case.doorbell(queue)
    cr.stream(case, beats)
    case.wait_records(queue)
    case.cmd("HEADERS 1")
    case.read(REG_APPEND_COUNT, 1)
    case.read(gc.REG_FAULT_TAIL, 0)
    case.cmd("ALLOW")
    cr.finalize_remapped(case, sequence, fresh, 3)
    gc.finish(case)


def case_inv_quiesce_remap(case):
    """The host moves entry 2 to a copy of its page while a job reads the
    table, starts an invalidate of the entry and quiesces the queue in the
    next write. Both complete within the drain target, and the job, run
    again, never reads the old page. An abort and an invalidate of every
    entry follow in the same way while another queue waits on the table."""
    gc.start(case, latency=150)
    case.fault_ring(8)
    first = case.add_queue(0, sq_size=8, cq_size=8)
    second = case.add_queue(1, sq_size=8, cq_size=8)
    case.program_queue(first)
    case.program_queue(second)
    sequence = cr.Sequence(case, 128, 6)
    pages = [sequence.ppns[2]]

    for step, (request, done) in enumerate(((CTRL_QUIESCE, QS_QUIESCE_DONE),
                                            (CTRL_ABORT, QS_ABORT_DONE))):
        old_page, old_size = sequence.page(2)
        moved = cr.unused_ppn(case, sequence)
        pages.append(moved)
        job = sequence.job(case, 6 * 64 - 9, bits=12)
        if request == CTRL_QUIESCE:
            sequence.place(case, first, job, restart=True)
        else:
            sequence.place(case, first, job, status=bm.ST_ABORTED, partial=True)
            waiting = sequence.job(case, 300, bits=10)
            sequence.place(case, second, waiting, cluster=None if case.large else 0)
        case.doorbell(first)
        case.cmd(f"WAIT_AR {old_page:x} {old_size} 40000")
        if request == CTRL_ABORT:
            case.doorbell(second)
        case.cmd(f"MEMW {sequence.bt_base + 8:x} {ba.entry_word(moved, sequence.tenant):08x}")
        cr.drained(case, cr.job_regions(job))
        if request == CTRL_QUIESCE:
            cr.invalidate(case, sequence.bt_base + 8, 1)
        else:
            case.write(cr.REG_INV_CMD, cr.INV_ALL)
        case.write(qreg(0, gc.Q_CTRL), CTRL_ENABLE | request)
        cr.wait_invalidate(case)
        case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
        case.cmd(f"FORBID_RD {old_page:x} {old_size}")
        case.poll(qreg(0, gc.Q_STATUS), done, done, 5000)
        case.poll(qreg(0, gc.Q_STATUS), QS_BUSY, 0, 5000)
        resume_queue(case, first, done)
        case.wait_records(first)
        if request == CTRL_ABORT:
            case.wait_records(second)
        case.cmd("ALLOW")
        sequence.ppns[2] = moved

    # every copy of page 2 holds the same rows, the table the first entry
    keys, values = sequence.initial
    cr.finalize(case, sequence)
    for ppn in pages[:-1]:
        case.write_page(sequence.kv_base, ppn, 128, keys[128:192], values[128:192])
    case.read(gc.REG_FAULT_TAIL, 0)
    gc.finish(case)


def case_fence_values(case):
    """Append fences compared unsigned: fences of 2^31 and 2^32 - 1 stay
    parked until aborted, a fence of 0 is met at once, a large fence with
    the enable clear is ignored, and fences of 1 and 2 follow the packets."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(2, sq_size=16, cq_size=16)
    case.program_queue(queue)
    q = queue.index
    sequence = cr.Sequence(case, 64, 3)

    # parked until aborted
    for fence in (1 << 31, (1 << 32) - 1):
        job = sequence.job(case, 150, bits=10)
        sequence.place(case, queue, job, fence=fence, status=bm.ST_ABORTED, partial=True)
        cr.set_record_cluster(case, queue, 0xFF)
        case.cmd(f"FORBID_RD {job.desc['q_base']:x} {2 * 64 * case.group}")
        case.doorbell(queue)
        case.poll(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
        case.cmd("WAIT 3000")
        case.read(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT | QS_BUSY, QS_FENCE_WAIT | QS_BUSY)
        case.read(qreg(q, gc.Q_CQ_TAIL), queue.cq_index - 1)
        case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
        case.poll(qreg(q, gc.Q_STATUS), QS_ABORT_DONE, QS_ABORT_DONE, 2000)
        case.poll(qreg(q, gc.Q_STATUS), QS_BUSY | QS_FENCE_WAIT, 0, 2000)
        case.cmd("ALLOW")
        resume_queue(case, queue, QS_ABORT_DONE)
        case.read(qreg(q, gc.Q_CQ_TAIL), queue.cq_index)

    # met at once or ignored
    sequence.place(case, queue, sequence.job(case, 150, bits=10), fence=0)
    job = sequence.job(case, 150, bits=10)
    case.place(queue, job, desc_over=dict(bt_base=sequence.bt_base, kv_base=sequence.kv_base,
                                          bt_length=sequence.bt_length,
                                          append_fence=(1 << 32) - 1),
               ppns=sequence.ppns)
    case.doorbell(queue)
    case.wait_records(queue)

    # fences of 1 and 2 against the packets
    _, beats = sequence.append(case, 160)
    cr.stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    sequence.place(case, queue, sequence.job(case, 161, bits=10), fence=1)
    _, beats = sequence.append(case, 170)
    sequence.place(case, queue, sequence.job(case, 171, bits=10), fence=2)
    case.doorbell(queue)
    case.poll(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 40000)
    case.read(qreg(q, gc.Q_CQ_TAIL), queue.cq_index - 1)
    cr.stream(case, beats)
    case.wait_records(queue)
    case.read(REG_APPEND_COUNT, 2)
    cr.finalize(case, sequence)
    gc.finish(case)


def case_queue_control(case):
    """A parked job keeps its place when the queue's enable is cleared and
    runs once its packet arrives, and queue_idle follows. A descriptor read
    error on the first beat, then on both beats, of a later descriptor stops
    the queue with SQ_HEAD on it, and after enable is cleared and set again
    the same descriptor runs."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(6, sq_size=8, cq_size=8)
    case.program_queue(queue)
    q = queue.index
    sequence = cr.Sequence(case, 128, 3)

    # parked, then disabled
    _, beats = sequence.append(case, 150)
    job = sequence.job(case, 151, bits=10)
    sequence.place(case, queue, job, fence=1)
    case.doorbell(queue)
    case.poll(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
    case.write(qreg(q, gc.Q_CTRL), 0)
    case.write(gc.REG_IRQ_CAUSE, 0x3FFFF)
    case.cmd("WAIT 500")
    case.read(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT | QS_BUSY, 0x3F)
    cr.stream(case, beats)
    case.wait_records(queue)
    case.read(qreg(q, gc.Q_STATUS), 0, 0x3F)
    case.read(gc.REG_IRQ_CAUSE, IRQ_QUEUE_IDLE | (1 << q), IRQ_QUEUE_IDLE | (1 << q))
    case.write(gc.REG_IRQ_CAUSE, 0x3FFFF)

    # descriptor read errors on one beat, then on both
    for first_beat_only in (True, False):
        case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
        good = sequence.job(case, 140, bits=10)
        sequence.place(case, queue, good)
        failing = sequence.job(case, 120, bits=10)
        sequence.place(case, queue, failing)
        slot = queue.sq_base + 128 * failing.sq_index
        size = 64 if first_beat_only else 128
        case.cmd(f"ERR_RD {slot:x} {size} {gc.AXI_DECERR}")
        case.doorbell(queue)
        case.poll(qreg(q, gc.Q_STATUS), QS_STOPPED | QS_BUSY, QS_STOPPED, 200000)
        case.read(qreg(q, gc.Q_SQ_HEAD), failing.sq_index)
        case.read(qreg(q, gc.Q_CQ_TAIL), failing.sq_index)
        case.read(gc.REG_ERROR, 1 << (8 + q), 1 << (8 + q))
        index = 0 if first_beat_only else 1
        case.expect_fault(index, 0, gc.FC_DESC_READ, q, gc.FS_CMD, address=slot, lpage=0,
                          entry=0, cluster=0xFF)
        case.cmd("ERR_CLEAR")
        case.write(gc.REG_ERROR, 0xFFFF)
        case.write(qreg(q, gc.Q_CTRL), 0)
        case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
        case.wait_records(queue)
        case.read(qreg(q, gc.Q_STATUS), CTRL_ENABLE, 0x3F)
    case.read(gc.REG_FAULT_TAIL, 2)
    cr.finalize(case, sequence)
    gc.finish(case)


def ring_round(case, queue, sequence, count, rng):
    """Post count jobs, wait for their records and hand the entries back."""
    for _ in range(count):
        job = sequence.job(case, int(rng.integers(60, 250)), bits=float(rng.uniform(6, 12)),
                           group_size=int(rng.integers(1, 9)))
        sequence.place(case, queue, job, cluster=None if case.large else 0)
        post(case, queue, job)
    case.doorbell(queue)
    case.wait_records(queue)
    case.write(qreg(queue.index, gc.Q_CQ_HEAD), queue.cq_index % queue.cq_size)


def case_parked_quiesce_wrap(case):
    """A job parked on its fence is quiesced while another queue wraps its
    three-entry rings. Its fence is met while the quiesce is held, and it
    must not start until the request is cleared. A second parked job is
    aborted the same way."""
    gc.setup_faults(case, 8)
    rng = case.rng
    parked_queue = case.add_queue(5, sq_size=4, cq_size=4)
    busy_queue = case.add_queue(1, sq_size=3, cq_size=3)
    case.program_queue(parked_queue)
    case.program_queue(busy_queue)
    q = parked_queue.index
    sequence = cr.Sequence(case, 64, 3)
    other = cr.Sequence(case, 128, 4)

    # park, quiesce, round of the busy queue
    _, beats = sequence.append(case, 150)
    parked = sequence.job(case, 151, bits=10)
    sequence.place(case, parked_queue, parked, fence=1, restart=True)
    case.doorbell(parked_queue)
    case.poll(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
    ring_round(case, busy_queue, other, 2, rng)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
    case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 2000)
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY | QS_FENCE_WAIT, 0, 2000)
    case.read(qreg(q, gc.Q_SQ_HEAD), 0)

    # the fence is met under the quiesce, no read of the parked job
    case.cmd(f"FORBID_RD {parked.desc['q_base']:x} {2 * 64 * case.group}")
    case.cmd(f"FORBID_RD {parked_queue.sq_base:x} 128")
    cr.stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    case.read(REG_APPEND_COUNT, 1)
    for _ in range(3):
        ring_round(case, busy_queue, other, 2, rng)
    case.read(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE | QS_BUSY | QS_FENCE_WAIT)
    case.read(qreg(q, gc.Q_CQ_TAIL), 0)
    case.cmd("ALLOW")
    resume_queue(case, parked_queue, QS_QUIESCE_DONE)
    ring_round(case, busy_queue, other, 1, rng)
    case.wait_records(parked_queue)

    # park again, abort while the busy queue wraps
    aborted = sequence.job(case, 152, bits=10)
    sequence.place(case, parked_queue, aborted, fence=2, status=bm.ST_ABORTED, partial=True)
    cr.set_record_cluster(case, parked_queue, 0xFF)
    case.doorbell(parked_queue)
    case.poll(qreg(q, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
    for _ in range(2):
        job = other.job(case, 200, bits=9)
        other.place(case, busy_queue, job, cluster=None if case.large else 0)
        post(case, busy_queue, job)
    case.doorbell(busy_queue)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
    case.poll(qreg(q, gc.Q_STATUS), QS_ABORT_DONE, QS_ABORT_DONE, 2000)
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY | QS_FENCE_WAIT, 0, 2000)
    case.wait_records(busy_queue)
    case.read(qreg(q, gc.Q_SQ_HEAD), 2)
    case.read(qreg(q, gc.Q_CQ_TAIL), 2)
    resume_queue(case, parked_queue, QS_ABORT_DONE)
    case.read(REG_APPEND_COUNT, 1)
    case.read(gc.REG_FAULT_TAIL, 0)
    cr.finalize(case, sequence, other)
    gc.finish(case)


def case_inv_append_reads(case):
    """Range and all invalidates of a table while eight packets through it
    wait for their write responses and jobs read the same pages. Every
    invalidate completes within the drain target after the last response,
    the tokens land and a fenced job reads them."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(0, sq_size=8, cq_size=8)
    case.program_queue(queue)
    sequence = cr.Sequence(case, 64, 6)
    tokens = [301 + n for n in range(3)] + [330, 331, 345, 360, 370]
    pages = [sequence.page(lp) for lp in (4, 5)]

    # a reader that sees none of the new tokens but shares their sectors
    reader = sequence.job(case, 301, bits=12)
    sequence.place(case, queue, reader)
    for base, size in pages:
        case.cmd(f"HOLD_WR {base:x} {size} 1200")
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {reader.desc['kv_base']:x} {POOL * 192 * 64} 40000")
    for token in tokens:
        sequence.hazard(case, token)
        cr.stream(case, sequence.append(case, token)[1])
    case.cmd("STREAM_IDLE 20000")
    case.cmd("WAIT 200")

    # invalidates while the writes are held
    cr.drained(case, cr.job_regions(reader))
    cr.invalidate(case, sequence.bt_base, 6)
    case.write(cr.REG_INV_CMD, cr.INV_ALL)
    case.read(cr.REG_INV_CMD, cr.INV_BUSY | cr.INV_PENDING)
    cr.wait_invalidate(case, 40000)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.cmd("UNTRACK")
    case.wait_records(queue)
    case.cmd("HAZARD_DONE")

    # fenced jobs read every new token, one more invalidate in flight
    case.cmd("CFG latency 150")
    final = sequence.job(case, 371, bits=10)
    sequence.place(case, queue, final, fence=len(tokens))
    causal = sequence.job(case, 371, bits=8, positions=[300, 302, 329, 331, 345, 359, 360, 370])
    sequence.place(case, queue, causal, fence=len(tokens))
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {final.desc['kv_base']:x} {POOL * 192 * 64} 40000")
    case.cmd("WAIT 400")
    case.write(cr.REG_INV_CMD, cr.INV_ALL)
    case.wait_records(queue)
    cr.wait_invalidate(case)
    case.read(REG_APPEND_COUNT, len(tokens))
    case.read(gc.REG_FAULT_TAIL, 0)
    cr.finalize(case, sequence)
    gc.finish(case)

# ============================================================================
# Requests swept across a boundary
# ============================================================================


def rows_window(job):
    return job.desc["out_base"], job.group_size * 2 * job.head_dim


def case_writeback_sweep(case):
    """An abort or a quiesce written 0 to 45 cycles after the first output
    write address of a job. The job has entered writeback, so it keeps its
    own OK record and outputs, the done bit comes at once and SQ_HEAD
    advances past it."""
    gc.start(case)
    queue = case.add_queue(6, sq_size=32, cq_size=32)
    case.program_queue(queue)
    q = queue.index
    sequence = cr.Sequence(case, 64, 4)
    for step, delay in enumerate(range(0, 48, 3)):
        request, done = ((CTRL_ABORT, QS_ABORT_DONE), (CTRL_QUIESCE, QS_QUIESCE_DONE))[step % 2]
        job = sequence.job(case, int(case.rng.integers(100, 250)), bits=10)
        sequence.place(case, queue, job)
        case.doorbell(queue)
        case.cmd("WAIT_AW {:x} {} 200000".format(*rows_window(job)))
        if delay:
            case.cmd(f"WAIT {delay}")
        case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | request)
        case.poll(qreg(q, gc.Q_STATUS), done, done, 200)
        case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 20000)
        case.read(qreg(q, gc.Q_SQ_HEAD), step + 1)
        case.read(qreg(q, gc.Q_CQ_TAIL), step + 1)
        resume_queue(case, queue, done)
    cr.finalize(case, sequence)
    gc.finish(case)


def case_doorbell_sweep(case):
    """A quiesce written 0 to 256 cycles after the doorbell, so that it meets
    the job in its descriptor fetch, at dispatch, in its query read and in
    its first key runs. The job stays in the ring with no record and no
    output write, then runs to the model once the queue is resumed."""
    gc.start(case)
    queue = case.add_queue(4, sq_size=32, cq_size=32)
    case.program_queue(queue)
    q = queue.index
    sequence = cr.Sequence(case, 128, 16)
    delays = (0, 1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64, 96, 128, 192, 256)
    for step, delay in enumerate(delays):
        job = sequence.job(case, int(case.rng.integers(600, 1000)), bits=10)
        sequence.place(case, queue, job, restart=True)
        case.doorbell(queue)
        if delay:
            case.cmd(f"WAIT {delay}")
        case.cmd("FORBID_WR {:x} {}".format(*rows_window(job)))
        case.cmd(f"FORBID_WR {queue.cq_base + 32 * step:x} 32")
        stop_queue(case, queue, job, CTRL_QUIESCE, QS_QUIESCE_DONE)
        case.read(qreg(q, gc.Q_SQ_HEAD), step)
        case.read(qreg(q, gc.Q_CQ_TAIL), step)
        case.cmd("WAIT 300")
        case.cmd("ALLOW")
        resume_queue(case, queue, QS_QUIESCE_DONE)
        case.wait_records(queue)
    cr.finalize(case, sequence)
    gc.finish(case)


def case_fence_dispatch_sweep(case):
    """Cluster 0 fenced 0 to 256 cycles after the doorbell of a job that
    finds every cluster free, so the fence meets the dispatch, the query
    read and the first key runs. The job ends on some cluster with its own
    result, and cluster 0 returns to service for the next step."""
    gc.start(case)
    queue = case.add_queue(2, sq_size=32, cq_size=32)
    case.program_queue(queue)
    sequence = cr.Sequence(case, 128, 12)
    delays = (0, 1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64, 96, 128, 192, 256)
    for delay in delays:
        job = sequence.job(case, int(case.rng.integers(400, 760)), bits=10)
        sequence.place(case, queue, job, restart=True, cluster=None)
        case.doorbell(queue)
        if delay:
            case.cmd(f"WAIT {delay}")
        cl.fence(case, 0x1, 20000)
        case.wait_records(queue)
        cl.unfence(case)
    cr.finalize(case, sequence)
    gc.finish(case)

# ============================================================================
# Settings, tables and rings
# ============================================================================


def effective(value, top):
    return min(max(value, 1), top)


def case_settings_steps(case):
    """A commit requested while each job runs, so that every next job runs
    with a new read-ID limit, key burst cap, lookahead, tenant check and
    pool limit. Out-of-range settings read back as written and act as their
    clamp. Faults follow the set each job was dispatched with."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(3, sq_size=16, cq_size=16)
    case.program_queue(queue)
    steps = (
        # rdlimit, burst cap, flags, pool, data
        (64, 16, FLAG_TENANT, POOL, "ok"),
        (1, 1, FLAG_TENANT, POOL, "ok"),
        (0, 0, 0, POOL, "tenant"),
        (100, 31, FLAG_TENANT, POOL, "tenant"),
        (3, 5, FLAG_TENANT | FLAG_LOOKAHEAD, 2048, "pool"),
        (7, 2, FLAG_TENANT, POOL, "pool"),
        (2, 16, FLAG_LOOKAHEAD, 2048, "ok"),
    )
    fault = 0
    case.write(gc.REG_SET_FLAGS, FLAG_TENANT)
    case.commit()
    previous = None
    for rdlimit, burstcap, flags, pool, data in steps:
        job = gc.random_job(case, (128, 64)[len(queue.jobs) % 2], 8,
                            int(case.rng.integers(300, 700)))
        pages = (job.context_length + 63) // 64
        ppns = [int(p) for p in case.rng.choice(2048, size=pages, replace=False)]
        bad = pages // 2
        exact = not flags & FLAG_LOOKAHEAD
        if data == "ok":
            case.place(queue, job, ppns=ppns, compare_key_beats=exact)
        elif data == "tenant":
            entry = (1 << 31) | (0x12 << 23) | ppns[bad]
            status = bm.ST_FAULT if flags & FLAG_TENANT else bm.ST_OK
            case.place(queue, job, ppns=ppns, bt_over={bad: entry}, status=status,
                       partial=status != bm.ST_OK,
                       compare_key_beats=exact and status == bm.ST_OK)
            if status == bm.ST_FAULT:
                case.expect_fault(fault, job.tag, gc.FC_TENANT, queue.index, gc.FS_XLATE,
                                  address=job.desc["bt_base"] + 4 * bad, lpage=bad,
                                  entry=entry)
                fault += 1
        else:
            ppns[bad] = 3000 + bad
            status = bm.ST_FAULT if pool <= ppns[bad] else bm.ST_OK
            case.place(queue, job, ppns=ppns, status=status, partial=status != bm.ST_OK,
                       compare_key_beats=exact and status == bm.ST_OK)
            if status == bm.ST_FAULT:
                entry = (1 << 31) | (0x11 << 23) | ppns[bad]
                case.expect_fault(fault, job.tag, gc.FC_POOL_BOUND, queue.index,
                                  gc.FS_XLATE, address=job.desc["bt_base"] + 4 * bad,
                                  lpage=bad, entry=entry)
                fault += 1

        # the commit waits for the running job, the next job gets the new set
        case.write(REG_SET_RDLIMIT, rdlimit)
        case.write(REG_SET_BURSTCAP, burstcap)
        case.write(gc.REG_SET_FLAGS, flags)
        case.write(gc.REG_SET_POOL, pool)
        case.write(gc.REG_SET_COMMIT, 1)
        if previous is not None:
            case.read(gc.REG_SET_COMMIT, 1, 1)
        case.poll(gc.REG_SET_COMMIT, 1, 0, 400000)
        case.read(REG_ACT_RDLIMIT, rdlimit)
        case.read(REG_ACT_BURSTCAP, burstcap)
        case.read(gc.REG_ACT_FLAGS, flags)
        case.read(gc.REG_ACT_POOL, pool)
        case.cmd(f"CFG rdlimit {effective(rdlimit, 64)}")
        case.doorbell(queue)
        case.cmd(f"WAIT_AR {job.desc['q_base']:x} 64 40000")
        previous = job
    case.wait_records(queue)
    case.read(gc.REG_FAULT_TAIL, fault)
    gc.finish(case)

def case_commit_parked(case):
    """A commit requested while the only job is parked on its fence
    completes at once, and the job then runs with the new set. A second
    parked job whose fence is met while a commit waits for another queue's
    running job stays undispatched until the commit, so it faults under the
    tenant check that the commit turns on."""
    gc.setup_faults(case, 8)
    case.write(gc.REG_SET_FLAGS, FLAG_TENANT)
    case.commit()
    parked_queue = case.add_queue(0, sq_size=8, cq_size=8)
    long_queue = case.add_queue(1, sq_size=8, cq_size=8)
    case.program_queue(parked_queue)
    case.program_queue(long_queue)
    sequence = cr.Sequence(case, 64, 4)
    foreign = ba.entry_word(sequence.ppns[1], 0x12)

    # commit with nothing running, tenant check off
    _, beats = sequence.append(case, 200)
    job = sequence.job(case, 201, bits=10)
    sequence.entries[1] = foreign
    sequence.place(case, parked_queue, job, fence=1, cluster=None if case.large else 0)
    case.doorbell(parked_queue)
    case.poll(qreg(0, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
    case.write(gc.REG_SET_FLAGS, 0)
    case.write(gc.REG_SET_COMMIT, 1)
    case.poll(gc.REG_SET_COMMIT, 1, 0, 500)
    case.read(gc.REG_ACT_FLAGS, 0)
    case.read(qreg(0, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT)
    cr.stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    case.wait_records(parked_queue)

    # fence met while a commit waits for a running job
    long_job = gc.random_job(case, 128, 8, 3000, bits=10)
    case.place(long_queue, long_job, cluster=None if case.large else 0)
    _, beats = sequence.append(case, 210)
    late = sequence.job(case, 211, bits=10)
    sequence.place(case, parked_queue, late, fence=2, status=bm.ST_FAULT, partial=True,
                   cluster=None if case.large else 0)
    case.expect_fault(0, late.tag, gc.FC_TENANT, 0, gc.FS_XLATE,
                      address=sequence.bt_base + 4, lpage=1, entry=foreign,
                      cluster=None if case.large else 0)
    case.doorbell(parked_queue)
    case.poll(qreg(0, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
    case.doorbell(long_queue)
    case.cmd(f"WAIT_AR {long_job.desc['kv_base']:x} {POOL * 192 * 128} 40000")
    case.write(gc.REG_SET_FLAGS, FLAG_TENANT)
    case.write(gc.REG_SET_COMMIT, 1)
    cr.stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    case.read(gc.REG_SET_COMMIT, 1, 1)
    case.read(REG_APPEND_COUNT, 2)
    case.poll(gc.REG_SET_COMMIT, 1, 0, 400000)
    case.wait_records(long_queue)
    case.wait_records(parked_queue)
    case.read(gc.REG_FAULT_TAIL, 1)
    cr.finalize(case, sequence)
    gc.finish(case)


def case_readahead_edges(case):
    """Block-table read-ahead at the end of a table. With bt_length exactly
    16 the line of entry 16 must never be read. With bt_length 2^32 - 1 it
    may be read ahead, and its SLVERR must fault nothing."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(0, sq_size=8, cq_size=8)
    case.program_queue(queue)
    exact = gc.random_job(case, 64, 8, 1024, bits=10)
    case.place(queue, exact, desc_over=dict(bt_length=16))
    case.cmd(f"FORBID_RD {exact.desc['bt_base'] + 64:x} 64")
    case.doorbell(queue)
    case.wait_records(queue)
    case.cmd("ALLOW")
    for ctx in (1024, 1000, 4096 - 50):
        job = gc.random_job(case, 128, 8, ctx, bits=10)
        case.place(queue, job)
        slot = queue.sq_base + 128 * job.sq_index
        case.mem.write(slot + 0x38, gc.u32(0xFFFFFFFF))
        pages = (ctx + 63) // 64
        ahead = (ctx + 255) // 256 * 4
        assert (pages - 1) // 16 < ahead // 16
        line = job.desc["bt_base"] + 64 * (ahead // 16)
        case.cmd(f"ERR_RD {line:x} 64 {gc.AXI_SLVERR}")
        case.doorbell(queue)
        case.wait_records(queue)
        case.cmd("ERR_CLEAR")
    case.read(gc.REG_FAULT_TAIL, 0)
    case.read(gc.REG_FAULT_STATUS, 0)
    gc.finish(case)


def case_address_extremes(case):
    """Bases whose offsets carry across bit 32 and bit 34, a page pool near
    the top of the 64-bit space with ppns up to 2^23 - 1, and a key read
    error whose 64-bit address goes into the fault record."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(0, sq_size=8, cq_size=8)
    case.program_queue(queue)
    high_pool = 0xFFFF_F000_0000_0000
    ppns = [0x7FFFFF, 0x7FFFFE, 0x400000, 1, 0] + [0x7FFF00 + n for n in range(15)]
    job = gc.random_job(case, 128, 8, 20 * 64, bits=10)
    over = dict(kv_base=high_pool, q_base=0x2_FFFF_FC00, out_base=0x3_FFFF_FC00,
                bt_base=0x1_FFFF_FFC0)
    case.place(queue, job, desc_over=over, ppns=ppns)

    carry_pool = 0x0000_0000_FFFF_0000
    job = gc.random_job(case, 64, 8, 5 * 64, bits=8)
    over = dict(kv_base=carry_pool, q_base=0x7FFF_FFFF_FFFF_FC00,
                out_base=0x7FFF_FFFF_FFFF_E000, bt_base=0x6FFF_FFFF_FFFF_FFC0)
    case.place(queue, job, desc_over=over, ppns=[1, 2, 0x3FFFFF, 0x200000, 3])

    failing = gc.random_job(case, 128, 8, 300)
    case.place(queue, failing, status=bm.ST_READ_ERROR, partial=True,
               desc_over=dict(kv_base=high_pool + (1 << 40)), ppns=[0x7FFFF0, 9, 0x500000, 7, 8])
    address = gc.Case.key_addr(failing, 2, 0, 5)
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_DECERR}")
    case.expect_fault(0, failing.tag, gc.FC_KEY_READ, 0, gc.FS_FETCH, address=address,
                      lpage=2, entry=0)
    case.doorbell(queue)
    case.wait_records(queue)
    case.read(gc.REG_FAULT_TAIL, 1)
    gc.finish(case)

def case_ring_sizes(case):
    """Rings of the largest size, 65,536 entries, which must read back as
    written and take jobs, and rings of two entries, which hold one
    descriptor and one record at a time, on all eight queues at once with
    weights of 0 (acting as 1) to 15."""
    gc.start(case)
    weights = 0
    for q, weight in enumerate((0, 15, 1, 7, 0, 3, 15, 2)):
        weights |= weight << (4 * q)
    case.write(gc.REG_SET_WEIGHTS, weights)
    case.commit()
    case.read(gc.REG_ACT_WEIGHTS, weights)
    wide = [case.add_queue(q, sq_size=65536, cq_size=65536) for q in (0, 2, 4, 6)]
    narrow = [case.add_queue(q, sq_size=2, cq_size=2) for q in (1, 3, 5, 7)]
    for queue in wide + narrow:
        case.program_queue(queue)
        case.read(qreg(queue.index, gc.Q_SQ_SIZE), queue.sq_size)
        case.read(qreg(queue.index, gc.Q_CQ_SIZE), queue.cq_size)
    for queue in wide:
        for _ in range(3):
            case.place(queue, gc.random_job(case, 64, int(case.rng.integers(1, 9)),
                                            int(case.rng.integers(50, 300)), bits=10),
                       cluster=None)
        case.doorbell(queue)
    for _ in range(3):
        for queue in narrow:
            job = gc.random_job(case, 128, 8, int(case.rng.integers(50, 200)), bits=10)
            case.place(queue, job, cluster=None)
            post(case, queue, job)
            case.doorbell(queue)
        for queue in narrow:
            case.wait_records(queue)
            case.write(qreg(queue.index, gc.Q_CQ_HEAD), queue.cq_index % queue.cq_size)
    for queue in wide:
        case.wait_records(queue)
        case.read(qreg(queue.index, gc.Q_SQ_HEAD), 3)
    gc.finish(case)

# ============================================================================
# Registration
# ============================================================================


for _name, _function, _title in (
    ("top_stress_offsets", case_offsets, "offsets 0 to 2^32 - 1 at full-scale scores"),
    ("top_stress_row_mix", case_row_mix, "rows that prune differently in one job"),
    ("top_stress_reserved_bits", case_reserved_bits, "reserved descriptor bits set"),
    ("top_stress_sizes", case_sizes, "one token, one row, full groups, tile ends"),
    ("top_stress_max_context", case_max_context, "one job of 131,072 tokens"),
    ("top_stress_latency_swing", case_latency_swing, "read latency from 1 to 700 mid-job"),
    ("top_stress_xlate_thrash", case_xlate_thrash,
     "translation cache thrashed by long jobs over shared tables"),
    ("top_stress_write_backpressure", case_write_backpressure,
     "write channel stalls with appends and rows"),
    ("top_stress_mid_tile_errors", case_mid_tile_errors,
     "read errors in the middle tile of a job"),
    ("top_stress_burst_edge_errors", case_burst_edge_errors,
     "errors on the first and last beats of full bursts"),
    ("top_stress_header_race", case_header_race,
     "append header accepted as a job issues its first runs"),
    ("top_stress_header_at_clear", case_header_at_clear,
     "append header accepted as a held entry clears"),
    ("top_stress_header_race_values", case_header_race_values,
     "append header accepted as a job issues value reads"),
    ("top_stress_header_race_planes", case_header_race_planes,
     "append header accepted as later planes are read"),
    ("top_stress_fence_met_quiesce", case_fence_met_quiesce,
     "quiesce swept across the header that meets a fence"),
    ("top_stress_abort_error_sweep", case_abort_error_sweep,
     "abort swept across a key read error"),
    ("top_stress_fence_held_run_large", case_fence_held_run,
     "cluster fence of a job held behind a packet"),
    ("top_stress_malformed_held", case_malformed_held,
     "malformed packets that hold a job's runs"),
    ("top_stress_reset_in_flight", case_reset_in_flight,
     "reset with a held run, a parked job, a commit and an invalidate"),
    ("top_stress_inv_quiesce_remap", case_inv_quiesce_remap,
     "invalidate of a moved entry with a quiesce or abort"),
    ("top_stress_fence_values", case_fence_values,
     "append fences compared unsigned at their extremes"),
    ("top_stress_queue_control", case_queue_control,
     "parked job of a disabled queue, descriptor errors and restart"),
    ("top_stress_quiesce_mid_packet", case_quiesce_mid_packet,
     "quiesce and abort between an append header and its body"),
    ("top_stress_parked_quiesce_wrap", case_parked_quiesce_wrap,
     "parked job quiesced while another queue wraps"),
    ("top_stress_inv_append_reads", case_inv_append_reads,
     "invalidates racing appends and reads of one table"),
    ("top_stress_writeback_sweep", case_writeback_sweep,
     "abort and quiesce swept past the first output write"),
    ("top_stress_doorbell_sweep", case_doorbell_sweep,
     "quiesce swept from the doorbell into the first runs"),
    ("top_stress_fence_dispatch_sweep_large", case_fence_dispatch_sweep,
     "cluster fence swept across a dispatch"),
    ("top_stress_commit_parked", case_commit_parked,
     "commit against jobs parked on their fence"),
    ("top_stress_readahead_edges", case_readahead_edges,
     "block-table read-ahead at the end of a table"),
    ("top_stress_address_extremes", case_address_extremes,
     "64-bit bases, carries and the top of the page pool"),
    ("top_stress_ring_sizes", case_ring_sizes,
     "rings of 65,536 and of two entries on eight queues"),
    ("top_stress_settings_steps", case_settings_steps,
     "settings changed between back-to-back jobs"),
):
    gc.register(_name, _function, _title)
