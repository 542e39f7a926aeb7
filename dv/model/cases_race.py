#!/usr/bin/env python3
# ============================================================================
# cases_race.py : append, invalidate and stop races at the ports
# ============================================================================

import bsk_append as ba
import bsk_model as bm
import cases_lookahead as cl
import cases_reconfig as cr
import gen_cases as gc
from gen_cases import qreg

# ============================================================================
# Registers and fields
# ============================================================================

REG_ACT_FLAGS    = 0x048
REG_INV_CMD      = 0x06C
REG_APPEND_COUNT = 0x0C0

INV_ALL          = 0x2
IRQ_INVALIDATE   = 1 << 12

CTRL_ENABLE      = 0x1
CTRL_QUIESCE     = 0x2
CTRL_ABORT       = 0x4

QS_BUSY          = 0x02
QS_QUIESCE_DONE  = 0x04
QS_ABORT_DONE    = 0x08

DRAIN_LIMIT      = 1000
POOL             = cr.POOL

# ============================================================================
# Helpers
# ============================================================================


def rewrite(case, sequence, token):
    """A packet that writes a token's own rows again, so a job that races it
    has one result whatever bytes its reads find."""
    krow = sequence.keys[token].copy()
    vrow = sequence.values[token].copy()
    header = sequence.header(token)
    sequence.writes.append((sequence.ppns[token // 64], token, krow, vrow))
    return ba.packet(header, krow, vrow, case.rng)


def pool_bytes(sequence):
    return POOL * 192 * sequence.head_dim


def least_key_beats(job):
    fetched, _ = bm.sector_survival(job, bm.run_job(job))
    return int(fetched.sum())

# ============================================================================
# Append headers against attention reads
# ============================================================================


GUARD_ROUNDS  = {False: 10, True: 6}
GUARD_PACKETS = 40


def case_append_guard(case):
    """Packets for tokens of the sectors a running job reads, queued back to
    back and offered with tvalid high 30% of the time, while the read ports
    accept about half of their addresses and answer in 1 to 4 cycles.
    Lookahead and the tenant check are on, and nothing is pruned. No burst
    over a packet's sectors may raise ARVALID from the cycle its header is
    accepted until every write of the packet has responded."""
    gc.start(case, latency=4, bp=70)
    for port in range(2 if case.large else 1):
        case.cmd(f"CFG bp_p{port} 50")
    case.cmd("LATENCY_RANGE 1 4")
    case.read(REG_ACT_FLAGS, 0x3)
    queue = case.add_queue(0, sq_size=16, cq_size=16)
    case.program_queue(queue)
    case.cmd("APPEND_GUARD 1")
    sequences = []
    rounds = GUARD_ROUNDS[case.large]
    for _ in range(rounds):
        sequence = cr.Sequence(case, 128, 4)
        sequences.append(sequence)
        job = sequence.job(case, 256)
        sequence.place(case, queue, job)
        case.doorbell(queue)
        case.cmd(f"WAIT_AR {sequence.kv_base:x} {pool_bytes(sequence)} 40000")
        for token in case.rng.choice(256, size=GUARD_PACKETS, replace=False):
            cr.stream(case, rewrite(case, sequence, int(token)))
        case.cmd("STREAM_IDLE 100000")
        case.wait_records(queue)
    case.cmd(f"APPEND_GUARD_DONE {rounds * GUARD_PACKETS}")
    case.read(REG_APPEND_COUNT, rounds * GUARD_PACKETS)
    case.read(gc.REG_FAULT_TAIL, 0)
    cr.finalize(case, *sequences)
    gc.finish(case)

# ============================================================================
# Invalidates faster than a fill returns
# ============================================================================


STORM_PERIOD   = 150
STORM_SEGMENT  = 1000
STORM_SEGMENTS = 6
STORM_WINDOW   = 1000
# One key run of an H = 64 page plane is eight beats. A window of 1,000
# cycles holds a 250-cycle fill and the run it translates twice over, so a
# job that progresses returns at least one run in every window.
STORM_LEAST    = 8


def case_inv_storm(case):
    """A 2,560-token decode job at H = 64 with a fixed 250-cycle memory,
    while INV_CMD = 2 is written every 150 cycles for 6,000 cycles and six
    packets for tokens past the job's context go through the same table.
    Before each 1,000 cycles of the storm the host moves one of the job's
    pages to a copy at a new ppn. The job must read at least eight beats in
    every 1,000-cycle window, no read may reach a moved page's old copy
    once an invalidate that started after the move has completed, and the
    job and the packets must end as the model says."""
    gc.start(case, latency=250)
    case.write(gc.REG_IRQ_ENABLE, IRQ_INVALIDATE)
    queue = case.add_queue(0)
    case.program_queue(queue)
    sequence = cr.Sequence(case, 64, 41)
    job = sequence.job(case, 40 * 64)
    sequence.place(case, queue, job)
    tokens = [40 * 64 + n for n in (1, 9, 22, 35, 47, 62)]
    beats = []
    for token in tokens:
        beats += sequence.append(case, token)[1]

    # copies of the moved pages at unused ppns
    moves = []
    taken = set(sequence.ppns)
    for lp in (3, 9, 15, 21, 28, 34):
        ppn = int(case.rng.integers(0, POOL))
        while ppn in taken:
            ppn = int(case.rng.integers(0, POOL))
        taken.add(ppn)
        keys, values = sequence.initial
        case.write_page(sequence.kv_base, ppn, 64, keys[64 * lp:64 * lp + 64],
                        values[64 * lp:64 * lp + 64])
        moves.append((lp, ppn))

    rows = job.group_size * 2 * job.head_dim
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {sequence.kv_base:x} {pool_bytes(sequence)} 40000")
    case.cmd(f"PROGRESS {sequence.kv_base:x} {pool_bytes(sequence)} {STORM_WINDOW} "
             f"{STORM_LEAST} {job.desc['out_base']:x} {rows}")
    cr.stream(case, beats)
    old_pages = []
    for lp, ppn in moves:
        page, size = sequence.page(lp)
        old_pages.append((page, size))
        case.cmd(f"MEMW {sequence.bt_base + 4 * lp:x} {ba.entry_word(ppn, sequence.tenant):08x}")
        case.cmd(f"STALE {page:x} {size}")
        case.cmd(f"INV_STORM {INV_ALL:x} {STORM_PERIOD} {STORM_SEGMENT}")
    case.cmd("PROGRESS_END")

    # the last invalidate keeps the drain bound, and every old copy is
    # closed once none is left running
    cr.drained(case, [(sequence.kv_base, pool_bytes(sequence)),
                      (sequence.bt_base, 4 * sequence.bt_length + 64)])
    case.write(REG_INV_CMD, INV_ALL)
    cr.wait_invalidate(case, 40000)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.cmd("UNTRACK")
    case.cmd("STALE_REPORT")
    for page, size in old_pages:
        case.cmd(f"FORBID_RD {page:x} {size}")
    case.cmd("STREAM_IDLE 100000")
    case.wait_records(queue)
    case.read(REG_APPEND_COUNT, len(tokens))
    case.read(gc.REG_FAULT_TAIL, 0)
    cr.finalize(case, sequence)
    gc.finish(case)

# ============================================================================
# Quiesce and abort rounds under random memory timing
# ============================================================================


STOP_ROUNDS   = 12
STOP_BEATS    = 150
STOP_CONTEXT  = 400


def stop_job(case, least):
    """A 400-token job with a small offset, either random rows or keys that
    die at planes 1 to 9 around one top sector. Its least fetching still
    holds more key beats than a stop may wait for, so every stop finds it
    before writeback."""
    rng = case.rng
    if rng.random() < 0.5:
        job = gc.random_job(case, 128, 8, STOP_CONTEXT, bits=float(rng.choice([0.25, 0.5, 1.0])))
    else:
        top = int(rng.integers(0, STOP_CONTEXT // 4))
        job = cl.death_job(case, STOP_CONTEXT, {}, default=(1, 2, 3, 4, 6, 9), top_sectors=(top,))
    assert least_key_beats(job) >= least
    return job


def case_quiesce_rounds(case):
    """A 400-token job, quiesced or aborted after 1 to 150 key beats and
    resumed, twelve times, with read latency drawn from 1 to 300 cycles for
    every burst, 20% backpressure and any return order. Lookahead and the
    tenant check are on. Every quiesce leaves the job in its ring, every
    abort retires it ABORTED, and every job that ends ends as the model
    says."""
    gc.setup_faults(case, 8)
    gc.start(case, latency=150, bp=20)
    case.cmd("LATENCY_RANGE 1 300")
    case.read(REG_ACT_FLAGS, 0x3)
    queue = case.add_queue(4, sq_size=16, cq_size=16)
    case.program_queue(queue)
    q = queue.index
    rng = case.rng
    kinds = [("abort" if rng.random() < 0.5 else "quiesce") for _ in range(STOP_ROUNDS)]

    jobs = []
    for kind in kinds:
        if kind == "abort":
            jobs.append((stop_job(case, 2 * STOP_BEATS), bm.ST_ABORTED))
    jobs.append((stop_job(case, 2 * STOP_BEATS), bm.ST_OK))
    placed = []
    for job, status in jobs:
        if status == bm.ST_ABORTED:
            case.place(queue, job, status=status, partial=True)
        else:
            case.place(queue, job, restart=True)
        case.cmd(f"KV_REGION {job.desc['kv_base']:x} {192 * 128} {POOL}")
        placed.append(job)
    case.doorbell(queue)

    current = 0
    retired = 0
    for kind in kinds:
        job = placed[current]
        case.cmd(f"WAIT_KEYS {int(rng.integers(1, STOP_BEATS + 1))} 400000")
        request, done = ((CTRL_ABORT, QS_ABORT_DONE) if kind == "abort"
                         else (CTRL_QUIESCE, QS_QUIESCE_DONE))
        cr.drained(case, cr.job_regions(job))
        case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | request)
        case.poll(qreg(q, gc.Q_STATUS), done, done, 20000)
        case.cmd(f"RDRAIN {kind} {DRAIN_LIMIT}")
        case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 20000)
        if kind == "abort":
            current += 1
            retired += 1
        case.read(qreg(q, gc.Q_SQ_HEAD), current)
        case.read(qreg(q, gc.Q_CQ_TAIL), retired)
        case.write(qreg(q, gc.Q_STATUS), done)
        case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.cmd("UNTRACK")
    case.wait_records(queue)
    case.read(qreg(q, gc.Q_SQ_HEAD), len(placed))
    case.read(gc.REG_FAULT_TAIL, 0)
    gc.finish(case)

# ============================================================================
# Registration
# ============================================================================


for _name, _function, _title in (
    ("top_append_guard", case_append_guard,
     "append headers back to back against a job's reads of their sectors"),
    ("top_inv_storm", case_inv_storm,
     "invalidates of every entry faster than a fill returns"),
    ("top_quiesce_rounds", case_quiesce_rounds,
     "twelve quiesce or abort rounds under random memory timing"),
):
    gc.register(_name, _function, _title)
