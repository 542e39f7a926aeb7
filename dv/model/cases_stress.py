#!/usr/bin/env python3
# ============================================================================
# cases_stress.py : crosses of sizes, timing, errors and control
# ============================================================================

import numpy as np

import bsk_model as bm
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

DRAIN_LIMIT      = 1000
POOL             = 4096
INT12_MAX        = 2047
INT12_MIN        = -2048

# ============================================================================
# Helpers
# ============================================================================


def kv_window(job):
    return job.desc["kv_base"], POOL * 192 * job.head_dim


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
    case.doorbell(queue)
    case.wait_records(queue)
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
    for n, queue in enumerate(queues):
        for head_dim, ctx, bits in shapes[n:n + 2]:
            case.place(queue, gc.random_job(case, head_dim, 8, ctx, bits=bits))
        case.doorbell(queue)
    swing(case, 160, (1, 1, 2, 5, 40, 300, 500, 700), (0, 0, 10, 50))
    calm(case)
    for queue in queues:
        case.wait_records(queue)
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

# ============================================================================
# Registration
# ============================================================================


for _name, _function, _title in (
    ("top_stress_offsets", case_offsets, "offsets 0 to 2^32 - 1 at full-scale scores"),
    ("top_stress_sizes", case_sizes, "one token, one row, full groups, tile ends"),
    ("top_stress_max_context", case_max_context, "one job of 131,072 tokens"),
    ("top_stress_latency_swing", case_latency_swing, "read latency from 1 to 700 mid-job"),
    ("top_stress_write_backpressure", case_write_backpressure,
     "write channel stalls with appends and rows"),
    ("top_stress_mid_tile_errors", case_mid_tile_errors,
     "read errors in the middle tile of a job"),
):
    gc.register(_name, _function, _title)
