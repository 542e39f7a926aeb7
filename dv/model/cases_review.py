# ============================================================================
# cases_review.py : rounding ties, ring wrap and reset access cases
# ============================================================================

from fractions import Fraction

import numpy as np

import bsk_model as bm
import gen_cases as gc

# ============================================================================
# Exact BF16 ties on the full path
# ============================================================================

# Equal weights (ls_mant 0) make every output the mean of the visible values,
# so a value row chosen per prefix puts each row's quotient on a tie
TIE_TOP = (2044, -2044, 2036, -2036, 1022, -1022, 511, -511)


def tie_columns(rng, head_dim, tokens):
    """Means m[n][h] for n = 1..tokens visible tokens, every one a BF16 tie."""
    means = np.zeros((tokens, head_dim), dtype=np.int64)
    for h in range(head_dim):
        if h < len(TIE_TOP):
            means[:, h] = TIE_TOP[h]
            continue
        kind = h % 4
        if kind == 0:
            walk = 257 + 2 * np.clip(np.cumsum(rng.integers(-1, 2, size=tokens)) + 60, 0, 127)
        elif kind == 1:
            walk = -(257 + 2 * np.clip(np.cumsum(rng.integers(-1, 2, size=tokens)) + 60, 0, 127))
        elif kind == 2:
            walk = 2 * (257 + 2 * np.clip(np.cumsum(rng.integers(-1, 2, size=tokens)) + 60,
                                          0, 127))
        else:
            walk = np.full(tokens, 4 * int(rng.choice([257, 301, 383, 445, 509])))
        means[:, h] = walk
    return means


def values_for_means(means):
    """Token values whose prefix means are the given means."""
    tokens = means.shape[0]
    values = np.zeros_like(means)
    for n in range(1, tokens + 1):
        values[n - 1] = n * means[n - 1] - (n - 1) * (means[n - 2] if n > 1 else 0)
    assert values.min() >= -2048 and values.max() <= 2047
    return values


def is_tie(numerator, denominator):
    quotient = abs(Fraction(numerator, denominator))
    if quotient == 0:
        return False
    exponent = quotient.numerator.bit_length() - quotient.denominator.bit_length()
    if Fraction(2) ** exponent > quotient:
        exponent -= 1
    scaled = quotient / Fraction(2) ** (exponent - 7)
    return scaled - (scaled.numerator // scaled.denominator) == Fraction(1, 2)


def count_ties(job):
    result = job.result
    ties = 0
    for i in range(job.group_size):
        for h in range(job.head_dim):
            ties += is_tie(result.acc[i][h], result.den[i])
    return ties, job.group_size * job.head_dim


def case_rounding_ties(case):
    gc.start(case)
    queue = case.add_queue(0)
    case.program_queue(queue)
    jobs = []

    # Row i sees tokens 0 to i, so its mean runs over i + 1 values
    for head_dim in (64, 128):
        values = values_for_means(tie_columns(case.rng, head_dim, 8))
        job = case.make_job(head_dim, 8, 8, positions=list(range(8)), offset=bm.OFFSET_MAX,
                            ls=(0, 0), values=values)
        jobs.append(case.place(queue, job))

    # Constant columns over a whole tile, rows ending at random positions
    means = tie_columns(case.rng, 128, 1)
    values = np.repeat(means, 256, axis=0)
    positions = sorted(int(p) for p in case.rng.integers(0, 256, size=8))
    job = case.make_job(128, 8, 256, positions=positions, offset=bm.OFFSET_MAX, ls=(0, 0),
                        values=values)
    jobs.append(case.place(queue, job))

    case.doorbell(queue)
    case.wait_records(queue)
    gc.finish(case)

    for job in jobs:
        ties, total = count_ties(job)
        assert ties == total, (job.tag, ties, total)
        case.notes.append(f"job 0x{job.tag:08x}: {ties} of {total} outputs on an exact tie")

# ============================================================================
# Every ring wraps with jobs in flight
# ============================================================================

RING_SIZES = ((2, 3), (3, 2), (4, 5), (5, 4), (2, 2), (3, 4), (4, 2), (5, 3))


def resubmit(case, queue, job):
    """Ring slot reused with its descriptor unchanged: the job runs again."""
    sq_index = queue.sq_tail
    assert sq_index == job.sq_index
    queue.sq_tail = (queue.sq_tail + 1) % queue.sq_size
    result = job.result
    record = bytearray(32)
    mask = bytearray([0xFF]) * 32
    record[0:4] = gc.u32(job.tag)
    record[4:8] = gc.u32(bm.ST_OK | (queue.index << 8))
    record[8:12] = gc.u32(sq_index)
    record[12:16] = gc.u32(result.survivors)
    record[20:24] = gc.u32(result.value_beats)
    record[24:28] = gc.u32(result.weight_underflow)
    mask[16:20] = bytes(4)
    case.expect_bytes(queue.cq_base + 32 * (queue.cq_index % queue.cq_size), record, mask)
    queue.cq_index += 1
    case.surv_jobs.append((job.tag, 0, result, job))


def case_ring_wrap(case):
    gc.start(case, latency=48)
    queues = []
    for index, (sq_size, cq_size) in enumerate(RING_SIZES):
        queue = case.add_queue(index, sq_size=sq_size, cq_size=cq_size)
        case.program_queue(queue)
        queue.total = max(sq_size, cq_size) + 2
        for slot in range(sq_size):
            head_dim = (64, 128)[(index + slot) % 2]
            context = int(case.rng.integers(40, 200))
            job = gc.random_job(case, head_dim, int(case.rng.integers(1, 9)), context, bits=10)
            case.place(queue, job, record=False)
        queue.sq_tail = 0
        queue.cq_index = 0
        queue.submitted = 0
        queue.recorded = 0
        queues.append(queue)

    # Expectations in ring order: slot n mod SQ_SIZE holds job n
    case.surv_jobs.clear()
    for queue in queues:
        for n in range(queue.total):
            resubmit(case, queue, queue.jobs[n % queue.sq_size])

    # The host keeps SQ_SIZE - 1 descriptors posted and lets the completion
    # ring fill before it consumes, so every poll ends on an exact CQ_TAIL
    for queue in queues:
        queue.submitted = min(queue.sq_size - 1, queue.total)
        case.write(gc.qreg(queue.index, gc.Q_SQ_TAIL), queue.submitted % queue.sq_size)
    while any(queue.recorded < queue.total for queue in queues):
        for queue in queues:
            if queue.recorded == queue.total:
                continue
            target = min(queue.recorded + queue.cq_size - 1, queue.submitted)
            case.poll(gc.qreg(queue.index, gc.Q_CQ_TAIL), 0xFFFFFFFF, target % queue.cq_size)
            case.write(gc.qreg(queue.index, gc.Q_CQ_HEAD), target % queue.cq_size)
            queue.recorded = target
            posted = min(queue.recorded + queue.sq_size - 1, queue.total)
            if posted > queue.submitted:
                queue.submitted = posted
                case.write(gc.qreg(queue.index, gc.Q_SQ_TAIL), posted % queue.sq_size)
    for queue in queues:
        case.poll(gc.qreg(queue.index, gc.Q_STATUS), 0x2, 0x0, 20000)
        case.read(gc.qreg(queue.index, gc.Q_SQ_HEAD), queue.total % queue.sq_size)
        case.read(gc.qreg(queue.index, gc.Q_CQ_TAIL), queue.total % queue.cq_size)
    gc.finish(case)

# ============================================================================
# Stream beat in the first cycle after reset
# ============================================================================


def row_bytes(case, row):
    data = bytearray()
    for value in row:
        data += ((int(value) & 0xFFF) | (int(case.rng.integers(0, 16)) << 12)).to_bytes(2, "little")
    return data


def append_packet(case, header, key_row, value_row):
    """Beats of one packet: the header, then the K and V rows."""
    beats = [header] + [key_row[n:n + 64] for n in range(0, len(key_row), 64)]
    beats += [value_row[n:n + 64] for n in range(0, len(value_row), 64)]
    for number, beat in enumerate(beats):
        value = int.from_bytes(bytes(beat).ljust(64, b"\0"), "little")
        case.cmd(f"BEAT {value:0128x} {int(number == len(beats) - 1)}")


def case_reset_stream(case):
    gc.start(case, latency=40)
    queue = case.add_queue(0)
    case.program_queue(queue)
    job = gc.random_job(case, 128, 8, 700, bits=10)
    case.place(queue, job, partial=True, record=False, outputs=False)
    case.doorbell(queue)
    case.cmd("WAIT 1500 4000")

    # Target page of the appended token, laid out with old rows
    head_dim = 64
    tenant = 0x11
    token = 130
    page = token // 64
    position = token % 64
    tps = bm.tokens_per_sector(head_dim)
    kv_base = case.region(64 * 192 * head_dim)
    bt_base = case.small(64, 64)
    ppns = [int(p) for p in case.rng.choice(64, size=page + 1, replace=False)]
    for logical, ppn in enumerate(ppns):
        case.mem.write(bt_base + 4 * logical, gc.u32((1 << 31) | (tenant << 23) | ppn))
    old_keys = case.rng.integers(-2048, 2048, size=(64, head_dim))
    old_values = case.rng.integers(-2048, 2048, size=(64, head_dim))
    case.write_page(kv_base, ppns[page], head_dim, old_keys, old_values)
    key = case.rng.integers(-2048, 2048, size=head_dim)
    value = case.rng.integers(-2048, 2048, size=head_dim)

    # Every sector line of the token: old bytes with the token's bytes replaced
    new_keys = old_keys.copy()
    new_values = old_values.copy()
    new_keys[position] = key
    new_values[position] = value
    scratch = gc.Case(case.name, 0, case.title)
    scratch.write_page(kv_base, ppns[page], head_dim, new_keys, new_values)
    after = scratch.mem
    sector = position // tps
    page_base = kv_base + ppns[page] * 192 * head_dim
    for plane in range(bm.PLANES):
        for line in (page_base + plane * 8 * head_dim + sector * 64,
                     page_base + 96 * head_dim + sector * 768 + plane * 64):
            case.expect_bytes(line, after.read(line, 64))

    header = bytearray(64)
    header[0x00:0x08] = gc.u64(bt_base)
    header[0x08:0x10] = gc.u64(kv_base)
    header[0x10:0x14] = gc.u32(token)
    header[0x14:0x18] = gc.u32(page + 1)
    header[0x18:0x1C] = gc.u32(0x7B000001)
    header[0x1C] = head_dim
    header[0x1D] = tenant
    # The source holds the packet until the last edge of the reset
    case.cmd("STREAM_PAUSE 1")
    append_packet(case, header, row_bytes(case, key), row_bytes(case, value))

    # Reset in mid-traffic, the header presented in the first cycle after it
    # together with a register read
    case.cmd("RESET_LAUNCH 3")
    case.read(gc.REG_ID, gc.REGS["ID_VALUE"])
    case.cmd("STREAM_IDLE 5000")
    case.cmd("HEADERS 1")
    case.poll(gc.REGS["REG_APPEND_COUNT"], 0xFFFFFFFF, 1, 5000)
    case.cmd("WAIT 2000")
    gc.finish(case)

# ============================================================================
# Registration
# ============================================================================

gc.register("top_rounding_ties", case_rounding_ties,
            "outputs on exact BF16 ties, carrying ties and ties at the largest output")
gc.register("top_ring_wrap", case_ring_wrap,
            "every submission and completion ring wraps with jobs in flight")
gc.register("top_reset_stream", case_reset_stream,
            "append header in the first cycle after a reset in mid-traffic")
