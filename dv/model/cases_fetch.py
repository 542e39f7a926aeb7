# ============================================================================
# cases_fetch.py : fetch window cases at the top level
# ============================================================================

import numpy as np

import bsk_model as bm
import gen_cases as gc

SLOTS_PER_CLUSTER = 256
OPEN_TILES        = 16
SLOW_MEMORY       = 200


def run_queue(case, jobs, limit=4000000):
    queue = case.add_queue(0)
    case.program_queue(queue)
    for job in jobs:
        case.place(queue, job)
    case.doorbell(queue)
    case.wait_records(queue, limit=limit)
    return queue


def slots_needed(case, job):
    """Scoreboard slots of the visible sectors of one job."""
    tps = bm.tokens_per_sector(job.head_dim)
    tokens_per_slot = 2 if case.large else 4
    return ((job.context_length + tps - 1) // tps) * tps // tokens_per_slot


def ladder_job(case, context, head_dim=128, top_token=0, planes=(1,), offset=16):
    """One token at 2047 under a query of ones. Every other sector draws the
    plane it dies at, and its keys share the top key's bits above that plane
    and hold a 0 where the top key holds a 1. The offset stays below head_dim,
    so the sector outlives the planes above and dies at its own once the top
    token's plane is in."""
    group_size = case.width(8)
    tps = bm.tokens_per_sector(head_dim)
    q = np.ones((group_size, head_dim), dtype=np.int64)
    keys = np.zeros((context, head_dim), dtype=np.int64)
    for sector in range((context + tps - 1) // tps):
        plane = int(case.rng.choice(planes))
        low = 2048 - (1 << (12 - plane))
        rows = min(tps, context - sector * tps)
        keys[sector * tps:sector * tps + rows] = case.rng.integers(
            low, low + (1 << (11 - plane)), size=(rows, head_dim))
    keys[top_token] = 2047
    return case.make_job(head_dim, group_size, context, offset=offset, ls=(1, 0), q=q,
                         keys=keys)


def sectors_by_plane(job):
    result = bm.run_job(job)
    fetched, total = bm.sector_survival(job, result)
    return [int(f) for f in fetched], total

# ============================================================================
# Every slot and open tile taken
# ============================================================================


def case_slots_full(case):
    gc.start(case, latency=SLOW_MEMORY)

    # Nothing is pruned at the largest offset, so the slots run out first
    full = gc.random_job(case, 128, 8, 16 * bm.TILE_TOKENS + 37)
    assert slots_needed(case, full) > SLOTS_PER_CLUSTER

    # The top sector of tile 0 needs twelve round trips to retire its tile,
    # while every other sector dies at plane 1 and frees its slots, so later
    # tiles keep opening until the open-tile limit holds them
    sparse = ladder_job(case, (OPEN_TILES + 4) * bm.TILE_TOKENS, head_dim=64)

    run_queue(case, [full, sparse])
    for job in (full, sparse):
        fetched, total = sectors_by_plane(job)
        case.notes.append(f"job 0x{job.tag:08x}: {slots_needed(case, job)} slots at open, "
                          f"ideal sectors by plane {fetched} of {total}")
    gc.finish(case)

# ============================================================================
# Late-plane runs of several open tiles
# ============================================================================


def case_late_runs(case):
    gc.start(case, latency=SLOW_MEMORY)
    jobs = [gc.random_job(case, 128, 8, 6 * bm.TILE_TOKENS + 11, bits=12),
            gc.perf_profile(case, "scattered", ctx=2048, head_dim=64),
            gc.random_job(case, 64, 8, 5 * bm.TILE_TOKENS, bits=14)]
    run_queue(case, jobs)
    for job in jobs:
        fetched, total = sectors_by_plane(job)
        case.notes.append(f"job 0x{job.tag:08x}: ideal sectors by plane {fetched} of {total}")
        assert fetched[bm.PLANES - 1] >= total // 8, (job.tag, fetched)
    gc.finish(case)

# ============================================================================
# Lookahead with heavy slot reuse
# ============================================================================


def case_lookahead_reuse(case):
    gc.start(case, latency=SLOW_MEMORY, bp=40)
    jobs = [ladder_job(case, 3000, top_token=5, planes=(1, 2, 3)),
            ladder_job(case, 2500, head_dim=64, top_token=300, planes=(1, 1, 2)),
            ladder_job(case, 2300, top_token=200, planes=(1, 2))]
    run_queue(case, jobs)
    for job in jobs:
        fetched, total = sectors_by_plane(job)
        case.notes.append(f"job 0x{job.tag:08x}: ideal sectors by plane {fetched} of {total}")
        assert fetched[4] <= total // 4, (job.tag, fetched)
    gc.finish(case)

# ============================================================================
# Every sector but the maximum's dies at plane 1
# ============================================================================


def case_die_plane1(case):
    gc.start(case)
    jobs = [ladder_job(case, 1000, top_token=0),
            ladder_job(case, 700, head_dim=64, top_token=0)]
    run_queue(case, jobs)
    for job in jobs:
        fetched, total = sectors_by_plane(job)
        assert fetched[0] == total and fetched[1] == total, fetched
        assert all(f == 1 for f in fetched[2:]), fetched
        case.notes.append(f"job 0x{job.tag:08x}: ideal sectors by plane {fetched} of {total}")
    gc.finish(case)

# ============================================================================
# One tile and one token past it
# ============================================================================


def case_one_tile(case):
    gc.start(case)
    jobs = [gc.random_job(case, 128, 8, bm.TILE_TOKENS),
            gc.random_job(case, 128, 8, bm.TILE_TOKENS + 1),
            gc.random_job(case, 64, 8, bm.TILE_TOKENS, bits=10),
            gc.random_job(case, 64, 8, bm.TILE_TOKENS + 1, bits=10)]
    run_queue(case, jobs)
    gc.finish(case)

# ============================================================================
# Translation hit rate of a long job
# ============================================================================

PERF_LONG_TOKENS = 131072
XLATE_LOOKUPS    = 11
XLATE_MISSES     = 12


def case_perf_long(case):
    gc.start(case, latency=SLOW_MEMORY, timeout=400000000)
    queue = case.add_queue(0)
    case.program_queue(queue)
    job = gc.perf_profile(case, "gqa", ctx=PERF_LONG_TOKENS)
    pool = 2 * PERF_LONG_TOKENS // 64
    case.place(queue, job, pool=pool)
    case.cmd(f"PERF_KEYS {job.desc['kv_base']:x} {192 * job.head_dim} {96 * job.head_dim} {pool}")
    case.write(gc.REG_PERF_CTRL, 1)
    case.doorbell(queue)
    case.wait_records(queue, limit=400000000)
    case.cmd("PERF_REPORT 0")
    case.cmd(f"SHOW {gc.REG_PERF_BASE + 4 * XLATE_LOOKUPS:03x} XLATE_LOOKUPS")
    case.cmd(f"SHOW {gc.REG_PERF_BASE + 4 * XLATE_MISSES:03x} XLATE_MISSES")
    fetched, total = bm.sector_survival(job, job.result)
    case.notes.append(f"ideal key sectors by plane {[int(f) for f in fetched]} of {total}")
    gc.finish(case)

# ============================================================================
# Registration
# ============================================================================

gc.register("top_slots_full", case_slots_full,
            "every scoreboard slot and every open tile taken")
gc.register("top_late_runs", case_late_runs,
            "late-plane runs of several open tiles under the age order")
gc.register("top_lookahead_reuse", case_lookahead_reuse,
            "lookahead beats in flight while slots are freed and taken again")
gc.register("top_die_plane1", case_die_plane1,
            "every sector but the maximum's dies at plane 1")
gc.register("top_one_tile", case_one_tile,
            "jobs of 256 and 257 tokens")
gc.register("top_perf_long", case_perf_long,
            "translation hit rate of a 131,072-token job")
