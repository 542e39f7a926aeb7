# ============================================================================
# cases_lookahead.py : deep lookahead, appends and fence cases
# ============================================================================

import numpy as np

import bsk_model as bm
import cases_large as cl
import cases_reconfig as cr
import gen_cases as gc

SLOW_MEMORY = 200
LONG_TOKENS = 8192
TOP         = 2047
OFFSET      = 16


def death_job(case, context, death, head_dim=128, default=(1,), top_sectors=(0,)):
    """Query of ones over keys that die at chosen planes.

    A sector listed in death dies at that plane, a sector in top_sectors holds
    the top key and is never pruned, and every other sector draws its plane
    from default. A dying key matches the top key above its plane and holds a
    0 at it, so with an offset below head_dim it dies exactly there once the
    top key's plane is scored in an older or the same tile."""
    group_size = case.width(8)
    tps = bm.tokens_per_sector(head_dim)
    sectors = (context + tps - 1) // tps
    q = np.ones((group_size, head_dim), dtype=np.int64)
    keys = np.zeros((context, head_dim), dtype=np.int64)
    for sector in range(sectors):
        rows = slice(sector * tps, min((sector + 1) * tps, context))
        count = rows.stop - rows.start
        if sector in top_sectors:
            keys[rows] = TOP
            continue
        plane = death.get(sector, int(case.rng.choice(default)))
        low = 2048 - (1 << (12 - plane))
        keys[rows] = case.rng.integers(low, low + (1 << (11 - plane)), size=(count, head_dim))
    return case.make_job(head_dim, group_size, context, offset=OFFSET, ls=(1, 0), q=q,
                         keys=keys)


def run_queue(case, jobs, limit=4000000):
    queue = case.add_queue(0)
    case.program_queue(queue)
    for job in jobs:
        case.place(queue, job)
    case.doorbell(queue)
    case.wait_records(queue, limit=limit)
    return queue


def note_planes(case, job):
    result = bm.run_job(job)
    fetched, total = bm.sector_survival(job, result)
    case.notes.append(f"job 0x{job.tag:08x}: ideal sectors by plane "
                      f"{[int(f) for f in fetched]} of {total}")
    return [int(f) for f in fetched], total

# ============================================================================
# Appends to another sequence during a long job
# ============================================================================


def case_append_long(case):
    """A long decode job reads a table that spans eight lines of the
    translation cache while packets for another sequence arrive throughout,
    and fenced jobs on a second queue read that sequence as it grows."""
    gc.setup_faults(case, 8)
    rng = case.rng
    main = case.add_queue(0)
    reader = case.add_queue(2)
    for queue in (main, reader):
        case.program_queue(queue)
    case.cmd(f"CFG latency {SLOW_MEMORY}")

    job = gc.random_job(case, 128, 8, LONG_TOKENS, bits=10)
    case.place(main, job, pool=2 * LONG_TOKENS // 64, cluster=None)
    case.doorbell(main)

    sequence = cr.Sequence(case, 128, 3)
    length = 60
    packets = 0
    for step in range(40):
        cr.stream(case, sequence.append(case, length)[1])
        length += 1
        packets += 1
        if step % 8 == 7:
            reading = sequence.job(case, length, bits=float(rng.uniform(6.0, 12.0)))
            sequence.place(case, reader, reading, fence=packets, cluster=None)
            case.doorbell(reader)
        case.cmd(f"WAIT 0 {int(rng.integers(100, 500))}")
    case.cmd("STREAM_IDLE 20000")

    case.wait_records(main, limit=20000000)
    case.wait_records(reader, limit=20000000)
    case.read(cr.REG_APPEND_COUNT, packets)
    case.read(gc.REG_FAULT_TAIL, 0)
    cr.finalize(case, sequence)
    gc.finish(case)

# ============================================================================
# A sector dies under a merged lookahead run
# ============================================================================


def case_merged_death(case):
    """In every page two adjacent sectors outlive the rest. One holds the top
    key and survives, the other dies at plane 5, 6 or 7, so both go out as one
    run at the late planes and a lookahead plane of that run carries a beat
    of a sector that has just died."""
    gc.start(case, latency=SLOW_MEMORY)
    context = 12 * bm.TILE_TOKENS
    tps = bm.tokens_per_sector(128)
    death = {}
    tops = [0]
    for page in range(context // 64):
        first = page * (64 // tps) + int(case.rng.integers(1, 64 // tps - 1))
        dying, living = (first, first + 1) if case.rng.random() < 0.5 else (first + 1, first)
        death[dying] = int(case.rng.choice((5, 6, 7)))
        tops.append(living)
    job = death_job(case, context, death, top_sectors=tops)
    run_queue(case, [job])
    fetched, total = note_planes(case, job)
    assert fetched[4] >= 2 * (context // 64) and fetched[8] <= fetched[4] // 2 + 1, fetched
    gc.finish(case)

# ============================================================================
# Read error and slot reuse at the deepest lookahead planes
# ============================================================================


def case_slverr_deep(case):
    """SLVERR on plane 11 of a surviving sector in the last tile, read while
    the other sectors of the tail die at late planes."""
    gc.setup_faults(case)
    queue = case.add_queue(0)
    case.program_queue(queue)
    context = 6 * bm.TILE_TOKENS
    tps = bm.tokens_per_sector(128)
    sectors = context // tps
    target = sectors - 1 - int(case.rng.integers(1, 40))
    job = death_job(case, context, {}, default=(1, 2, 8, 9, 10), top_sectors=(0, target))
    case.place(queue, job, status=bm.ST_READ_ERROR, partial=True)
    lp, sector = divmod(target, 64 // tps)
    address = gc.Case.key_addr(job, lp, bm.PLANES - 1, sector)
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_SLVERR}")
    good = gc.random_job(case, 128, 8, 300, bits=10)
    case.place(queue, good)
    rec, mask = case.expect_fault(0, job.tag, gc.FC_KEY_READ, 0, gc.FS_FETCH, address=address,
                                  lpage=lp, entry=0)
    case.cmd(f"CFG latency {SLOW_MEMORY}")
    case.doorbell(queue)
    case.wait_records(queue)
    case.read(gc.REG_FAULT_TAIL, 1)
    case.check_fault_last(rec, mask)
    note_planes(case, job)
    gc.finish(case)


def case_reuse_deep(case):
    """Sectors die at planes 8 to 10 across twenty tiles, so slots are freed
    with the deepest lookahead planes in flight and taken again by younger
    tiles and by the next job."""
    gc.start(case, latency=SLOW_MEMORY, bp=20)
    jobs = [death_job(case, 20 * bm.TILE_TOKENS, {}, default=(8, 9, 10)),
            death_job(case, 2500, {}, head_dim=64, default=(7, 9, 10), top_sectors=(40,)),
            death_job(case, 1800, {}, default=(1, 9, 10), top_sectors=(0, 430))]
    run_queue(case, jobs, limit=20000000)
    for job in jobs:
        fetched, total = note_planes(case, job)
        assert fetched[7] >= total // 2 and fetched[bm.PLANES - 1] <= total // 8, fetched
    gc.finish(case)

# ============================================================================
# Fixed-latency memory with deep lookahead
# ============================================================================


def case_fixed_latency(case):
    """Every latency is the same and nothing is held back, so lookahead
    planes of one sector issued on consecutive cycles return on consecutive
    cycles. A few sectors of the last tiles live to plane 11 while the rest
    die at plane 1."""
    gc.start(case, latency=SLOW_MEMORY, bp=0)
    context = 8 * bm.TILE_TOKENS
    tps = bm.tokens_per_sector(128)
    sectors = context // tps
    late = [int(s) for s in case.rng.choice(np.arange(sectors - 128, sectors), size=6,
                                            replace=False)]
    jobs = [death_job(case, context, {}, top_sectors=[0] + late),
            death_job(case, 4 * bm.TILE_TOKENS, {}, head_dim=64, default=(1, 1, 6),
                      top_sectors=(0, 120))]
    run_queue(case, jobs)
    for job in jobs:
        note_planes(case, job)
    gc.finish(case)

# ============================================================================
# Fence-returned job with a settings commit before its second dispatch
# ============================================================================


def case_fence_commit(case):
    """A job whose table has one entry of another tenant runs with the tenant
    check off until every cluster is fenced. The check is committed on
    while it waits in its ring, so its second dispatch faults on that entry."""
    gc.setup_faults(case)
    case.cmd("CFG latency 100")
    case.write(gc.REG_SET_FLAGS, 0x1)
    case.commit()
    case.read(gc.REG_ACT_FLAGS, 0x1)
    queue = cl.queues(case, 1)[0]

    job = cl.long_job(case, ctx=3000)
    pages = (job.context_length + 63) // 64
    bad_page = pages - 3
    ppns = [int(p) for p in case.rng.choice(cl.POOL, size=pages, replace=False)]
    entry = (1 << 31) | ((job.tenant ^ 0x5A) & 0xFF) << 23 | ppns[bad_page]
    case.place(queue, job, status=bm.ST_FAULT, partial=True, ppns=ppns,
               bt_over={bad_page: entry}, cluster=None)
    after = gc.random_job(case, 64, case.group, 400, bits=10)
    case.place(queue, after, cluster=None)
    rec, mask = case.expect_fault(0, job.tag, gc.FC_TENANT, 0, gc.FS_XLATE,
                                  address=job.desc["bt_base"] + 4 * bad_page, lpage=bad_page,
                                  entry=entry, cluster=None)

    case.write(gc.qreg(0, gc.Q_SQ_TAIL), 1)
    cl.wait_reads(case, job, beats=600)
    cl.fence(case, 0xF)
    case.read(gc.qreg(0, gc.Q_SQ_HEAD), 0)
    case.read(gc.qreg(0, gc.Q_CQ_TAIL), 0)
    case.write(gc.REG_SET_FLAGS, 0x3)
    case.commit()
    case.read(gc.REG_ACT_FLAGS, 0x3)
    cl.unfence(case)
    case.doorbell(queue)
    case.wait_records(queue)
    case.read(gc.REG_FAULT_TAIL, 1)
    case.check_fault_last(rec, mask)
    gc.finish(case)

# ============================================================================
# Registration
# ============================================================================

for name, function, title in (
    ("top_append_long", case_append_long,
     "appends to another sequence throughout a long job"),
    ("top_merged_death", case_merged_death,
     "a sector dies under a merged lookahead run at a late plane"),
    ("top_slverr_deep", case_slverr_deep,
     "SLVERR on plane 11 of a last-tile survivor"),
    ("top_reuse_deep", case_reuse_deep,
     "slots freed and reused with late lookahead planes in flight"),
    ("top_fixed_latency", case_fixed_latency,
     "fixed-latency memory with deep lookahead"),
    ("top_fence_commit_large", case_fence_commit,
     "fence-returned job runs with the settings of its second dispatch"),
):
    gc.register(name, function, title)
