# ============================================================================
# cases_stop.py : stops that race writeback, read errors and faults
# ============================================================================

import bsk_model as bm
import gen_cases as gc
from gen_cases import qreg, register, u32

# ============================================================================
# Registers and fields
# ============================================================================

REG_FENCE        = 0x070
REG_FENCE_STATUS = 0x074

CTRL_ENABLE      = 0x1
CTRL_QUIESCE     = 0x2
CTRL_ABORT       = 0x4

QS_BUSY          = 0x02
QS_QUIESCE_DONE  = 0x04
QS_ABORT_DONE    = 0x08

ALL_CAUSES       = 0x3FFFF
DRAIN_LIMIT      = 1000
POOL             = 4096
HEAD_DIM         = 64
CONTEXT          = 100
RACE_BITS        = 0.5
FOLLOW_BITS      = 10
STEP_CYCLES      = 20000
RECORD_LIMIT     = 200000

# Write acceptance after the job's last value beat, around the cycle where
# writeback takes the first accumulator chunk
WRITEBACK_DELAYS = range(16, 49)
# Write acceptance after the error beat
ERROR_DELAYS     = range(0, 9)
# Extra hold of the earlier key read after the later one has returned
PAIR_HOLDS       = (20, 150, 500)

# ============================================================================
# Script helpers
# ============================================================================


def job_record(job, queue, status, cluster):
    """Completion record and mask as the case container lays them out."""
    rec = bytearray(32)
    mask = bytearray([0xFF]) * 32
    rec[0:4] = u32(job.tag)
    rec[4:8] = u32(status | (queue.index << 8))
    rec[8:12] = u32(job.sq_index)
    if cluster is None:
        mask[6] = 0
    else:
        rec[6] = cluster
    if status == bm.ST_OK:
        rec[12:16] = u32(job.result.survivors)
        rec[20:24] = u32(job.result.value_beats)
        rec[24:28] = u32(job.result.weight_underflow)
        mask[16:20] = bytes(4)
    else:
        mask[12:28] = bytes(16)
    return rec, mask


def output_image(job):
    """Output rows of an OK job as the model writes them."""
    data = bytearray()
    for i in range(job.group_size):
        for h in range(job.head_dim):
            data += int(job.result.out_bits[i, h]).to_bytes(2, "little")
    return data


def mem_lines(case, prefix, addr, data, mask=None):
    """Line compares of the bytes at addr, each run behind prefix."""
    if mask is None:
        mask = bytes([0xFF]) * len(data)
    lines = {}
    for n in range(len(data)):
        entry = lines.setdefault((addr + n) & ~63, [bytearray(64), bytearray(64)])
        entry[0][(addr + n) & 63] = data[n]
        entry[1][(addr + n) & 63] = mask[n]
    for line in sorted(lines):
        value = int.from_bytes(lines[line][0], "little")
        bits = int.from_bytes(lines[line][1], "little")
        case.cmd(f"{prefix}MEM {line:x} {value:0128x} {bits:0128x}")


def take_record(queue):
    """Ring slot of the next record, for a job placed with record=False."""
    addr = queue.cq_base + 32 * (queue.cq_index % queue.cq_size)
    queue.cq_index += 1
    return addr


def outcome(case, prefix, job, queue, addr, status, cluster):
    """Record at addr and output buffer of a job that retired with status,
    each compare run behind prefix. An OK job has its exact record and
    outputs, any other leaves its output buffer untouched."""
    rec, mask = job_record(job, queue, status, cluster)
    mem_lines(case, prefix, addr, rec, mask)
    if status == bm.ST_OK:
        mem_lines(case, prefix, job.desc["out_base"], output_image(job))
    else:
        mem_lines(case, prefix, job.desc["out_base"], bytes([gc.SENTINEL]) * case.group * 2 * 128)


def either_outcome(case, job, queue, addr, first, second, cluster):
    """The record at addr holds one of two statuses."""
    case.cmd(f"BYTE_IN {addr + 4:x} {first:x} {second:x}")
    for status in (first, second):
        outcome(case, f"IF_BYTE {addr + 4:x} {status:x} ", job, queue, addr, status, cluster)


def fault_record(case, job, cause, source, address, lpage, entry, cluster):
    rec = bytearray(32)
    rec[0:4] = u32(job.tag)
    rec[4:8] = u32(cause | (job.queue << 8) | (source << 12) | (cluster << 16))
    rec[8:16] = address.to_bytes(8, "little")
    mask = bytearray([0xFF]) * 32
    # a field given as None may hold any value
    if lpage is None:
        mask[16:20] = bytes(4)
    else:
        rec[16:20] = u32(lpage)
    if entry is None:
        mask[20:24] = bytes(4)
    else:
        rec[20:24] = u32(entry)
    return rec, mask


def find_record(case, rec, mask, low, high=1, prefix=""):
    """low to high copies of the record anywhere in the fault ring."""
    value = int.from_bytes(rec, "little")
    bits = int.from_bytes(mask, "little")
    case.cmd(f"{prefix}REC_FIND {case.fault_base:x} {case.fault_size} {low} {high} "
             f"{value:064x} {bits:064x}")


def stop_after(case, beats, delay, register_addr, value, windows, limit=400000):
    spans = " ".join(f"{base:x} {size}" for base, size in windows)
    case.cmd(f"W_AFTER {beats} {delay} {limit} {register_addr:03x} {value:08x} {spans}")


def value_windows(job):
    """Value halves of the job's pages."""
    page_bytes = 192 * job.head_dim
    return [(job.desc["kv_base"] + ppn * page_bytes + 96 * job.head_dim, 96 * job.head_dim)
            for ppn in job.ppns]


def resume(case, queue, done):
    q = queue.index
    case.write(qreg(q, gc.Q_STATUS), done)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.read(qreg(q, gc.Q_STATUS), CTRL_ENABLE, 0x1D)


def follow_up(case, queue, cluster):
    """A job on the same queue and cluster after the race, to the model."""
    job = gc.random_job(case, HEAD_DIM, 8, 200, bits=FOLLOW_BITS)
    case.place(queue, job, cluster=cluster)
    case.doorbell(queue)
    case.wait_records(queue, limit=RECORD_LIMIT)


def race_shape(case):
    """Data of the race job. Every step of a sweep runs a copy, so that each
    step meets the same pipeline timing and only the stop moves."""
    return gc.random_job(case, HEAD_DIM, 8, CONTEXT, bits=RACE_BITS)


def race_job(case, shape):
    return case.make_job(shape.head_dim, shape.group_size, shape.context_length,
                         offset=shape.offset, ls=(shape.ls_mant, shape.ls_shift), q=shape.q,
                         keys=shape.keys, values=shape.values)


def begin(case, steps, latency=200):
    """A hang ends the case at the watchdog rather than at every poll."""
    gc.start(case, latency=latency, timeout=STEP_CYCLES * steps + 100000)


def clusters_of(case):
    """The large build runs every race on cluster 0 and again on cluster 1,
    which reads through port 1, with cluster 0 fenced."""
    return (0, 1) if case.large else (0,)


def serve_cluster(case, cluster):
    if cluster == 1:
        case.write(REG_FENCE, 0x1)
        case.poll(REG_FENCE_STATUS, 0x1, 0x1, 5000)


def unfence(case):
    case.write(REG_FENCE, 0)
    case.read(REG_FENCE_STATUS, 0, 0xF)

# ============================================================================
# Stop against writeback
# ============================================================================


def writeback_abort(case):
    """An abort accepted 20 to 44 cycles after the job's last value beat,
    across the cycle where writeback takes its first accumulator chunk. The
    job retires once, ABORTED without output or OK with the model's record
    and rows, abort_done follows within the drain limit and a job after it
    runs on the same cluster."""
    begin(case, len(WRITEBACK_DELAYS))
    queue = case.add_queue(0, sq_size=128, cq_size=128)
    shape = race_shape(case)
    case.program_queue(queue)
    q = queue.index
    for delay in WRITEBACK_DELAYS:
        job = race_job(case, shape)
        case.place(queue, job, status=bm.ST_ABORTED, partial=True, record=False, outputs=False)
        addr = take_record(queue)
        case.doorbell(queue)
        stop_after(case, job.result.value_beats, delay, qreg(q, gc.Q_CTRL),
                   CTRL_ENABLE | CTRL_ABORT, value_windows(job))
        case.poll(qreg(q, gc.Q_STATUS), QS_ABORT_DONE, QS_ABORT_DONE, 3000)
        case.cmd(f"DRAIN {DRAIN_LIMIT}")
        case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 3000)
        case.read(qreg(q, gc.Q_SQ_HEAD), job.sq_index + 1)
        case.read(qreg(q, gc.Q_CQ_TAIL), queue.cq_index)
        either_outcome(case, job, queue, addr, bm.ST_OK, bm.ST_ABORTED, 0)
        resume(case, queue, QS_ABORT_DONE)
        follow_up(case, queue, 0)
    gc.finish(case)


def writeback_quiesce(case):
    """A quiesce accepted 20 to 44 cycles after the job's last value beat.
    The job either retires OK at once or returns to its ring and runs again
    after the resume, so its one record and its rows always match the
    model."""
    begin(case, len(WRITEBACK_DELAYS))
    queue = case.add_queue(0, sq_size=128, cq_size=128)
    shape = race_shape(case)
    case.program_queue(queue)
    q = queue.index
    for delay in WRITEBACK_DELAYS:
        job = race_job(case, shape)
        case.place(queue, job, restart=True)
        case.doorbell(queue)
        stop_after(case, job.result.value_beats, delay, qreg(q, gc.Q_CTRL),
                   CTRL_ENABLE | CTRL_QUIESCE, value_windows(job))
        case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 3000)
        case.cmd(f"DRAIN {DRAIN_LIMIT}")
        case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 3000)
        head = job.sq_index
        case.cmd(f"REG_IN {qreg(q, gc.Q_SQ_HEAD):03x} ffffffff {head:x} {head + 1:x}")
        for index in (head, head + 1):
            case.cmd(f"IF_REG {qreg(q, gc.Q_SQ_HEAD):03x} ffffffff {index:x} "
                     f"R {qreg(q, gc.Q_CQ_TAIL):03x} {index:08x} ffffffff 0")
        resume(case, queue, QS_QUIESCE_DONE)
        case.wait_records(queue, limit=RECORD_LIMIT)
        follow_up(case, queue, 0)
    gc.finish(case)


def writeback_fence(case):
    """The fence of the job's cluster set 20 to 44 cycles after its last value
    beat. The job retires on cluster 0 or starts again on cluster 1, its
    record and rows match the model, FENCE_STATUS follows within the drain
    limit, a settings commit completes, and cluster 0 takes the next job."""
    begin(case, len(WRITEBACK_DELAYS))
    queue = case.add_queue(0, sq_size=128, cq_size=128)
    shape = race_shape(case)
    case.program_queue(queue)
    for delay in WRITEBACK_DELAYS:
        job = race_job(case, shape)
        case.place(queue, job, restart=True, cluster=None)
        addr = queue.cq_base + 32 * (job.sq_index % queue.cq_size)
        case.write(gc.REG_IRQ_ENABLE, gc.IRQ_FENCE)
        case.write(gc.REG_IRQ_CAUSE, ALL_CAUSES)
        case.cmd(f"WATCH 0 {job.desc['kv_base']:x} {POOL * 192 * job.head_dim}")
        case.cmd(f"WATCH 0 {job.desc['q_base']:x} {2 * job.head_dim * case.group}")
        case.cmd("ARM_IRQ")
        case.doorbell(queue)
        stop_after(case, job.result.value_beats, delay, REG_FENCE, 0x1, value_windows(job))
        case.poll(REG_FENCE_STATUS, 0x1, 0x1, 3000)
        case.cmd(f"FENCE_DRAIN {DRAIN_LIMIT} 0")
        case.write(gc.REG_IRQ_CAUSE, ALL_CAUSES)
        case.write(gc.REG_IRQ_ENABLE, ALL_CAUSES)
        case.write(gc.REG_SET_COMMIT, 1)
        case.poll(gc.REG_SET_COMMIT, 1, 0, 20000)
        case.wait_records(queue, limit=RECORD_LIMIT)
        case.cmd(f"BYTE_IN {addr + 6:x} 0 1")
        unfence(case)
        follow_up(case, queue, 0)
    gc.finish(case)

# ============================================================================
# Stop against a read error or translation fault
# ============================================================================


def error_target(case, job, kind):
    """Failing beat, fault cause, source, lpage and entry of one race."""
    if kind == "key":
        return gc.Case.key_addr(job, 0, 0, 0), gc.FC_KEY_READ, gc.FS_FETCH, 0, 0
    if kind == "query":
        return job.desc["q_base"], gc.FC_QUERY_READ, gc.FS_FETCH, 0, 0
    if kind == "value":
        # the value sector of the first survivor, plane 0
        token = int(job.result.survive.any(axis=0).nonzero()[0][0])
        lp, sector = token // 64, (token % 64) // bm.tokens_per_sector(job.head_dim)
        return gc.Case.value_addr(job, lp, 0, sector), gc.FC_VALUE_READ, gc.FS_FETCH, lp, 0
    if kind == "fill_read":
        # the lookup that meets the error may be page 0 or page 1
        return job.desc["bt_base"], gc.FC_FILL_READ, gc.FS_XLATE, None, None
    entry = (job.tenant & 0xFF) << 23 | job.ppns[0]
    return job.desc["bt_base"], gc.FC_ENTRY_INVALID, gc.FS_XLATE, 0, entry


def error_race(case, kind, request):
    """The error beat of the race's read returns 0 to 8 cycles before the
    stop's register write is accepted. The fault record must be written in
    every case, the job retires once with the error status or ABORTED, the
    done bit follows within the drain limit and a job after it runs on the
    same cluster. A quiesce may instead return the job to its ring. Once
    resumed, it runs to the model when the error was a read error, which is
    then cleared. An invalid entry stays in the table, so the job faults
    again with a second record and retires FAULT. Which way each step went
    is read from SQ_HEAD before the resume, and the record, the job's fault
    records and FAULT_TAIL must all follow that outcome."""
    begin(case, len(clusters_of(case)) * len(ERROR_DELAYS))
    case.fault_ring(64)
    queue = case.add_queue(0, sq_size=64, cq_size=64)
    case.program_queue(queue)
    q = queue.index
    shape = race_shape(case)
    error_status = bm.ST_FAULT if kind in ("fill", "fill_read") else bm.ST_READ_ERROR
    rerun_status = error_status if kind == "fill" else bm.ST_OK
    done = QS_ABORT_DONE if request == CTRL_ABORT else QS_QUIESCE_DONE
    sq_head, cq_tail = qreg(q, gc.Q_SQ_HEAD), qreg(q, gc.Q_CQ_TAIL)
    faults = 0
    for cluster in clusters_of(case):
        serve_cluster(case, cluster)
        for delay in ERROR_DELAYS:
            job = race_job(case, shape)
            bt_over = None
            if kind == "fill":
                # page 0 invalid: the valid bit of its entry is clear
                ppns = [int(p) for p in case.rng.choice(POOL, size=2, replace=False)]
                bt_over = {0: (job.tenant & 0xFF) << 23 | ppns[0]}
                case.place(queue, job, status=error_status, partial=True, ppns=ppns,
                           bt_over=bt_over, record=False, outputs=False)
            else:
                case.place(queue, job, status=error_status, partial=True, record=False,
                           outputs=False)
            addr = take_record(queue)
            beat, cause, source, lpage, entry = error_target(case, job, kind)
            if kind != "fill":
                case.cmd(f"ERR_RD {beat:x} 64 {gc.AXI_SLVERR}")
            case.doorbell(queue)
            stop_after(case, 1, delay, qreg(q, gc.Q_CTRL), CTRL_ENABLE | request, [(beat, 64)])
            case.poll(qreg(q, gc.Q_STATUS), done, done, 5000)
            case.cmd(f"DRAIN {DRAIN_LIMIT}")
            case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 5000)
            # judged by its own tag, so that one lost record fails one step
            rec, mask = fault_record(case, job, cause, source, beat, lpage, entry, cluster)
            case.poll(gc.REG_FAULT_LAST, 0xFFFFFFFF, job.tag, 3000)
            case.check_fault_last(rec, mask)
            find_record(case, rec, mask, 1)
            faults += 1
            case.cmd("ERR_CLEAR")
            head = job.sq_index
            returned = f"returned_{job.tag:08x}"
            if request == CTRL_ABORT:
                case.read(sq_head, head + 1)
                case.read(cq_tail, head + 1)
                either_outcome(case, job, queue, addr, error_status, bm.ST_ABORTED, cluster)
                resume(case, queue, done)
            else:
                # returned to its ring or retired
                case.cmd(f"REG_IN {sq_head:03x} ffffffff {head:x} {head + 1:x}")
                for index in (head, head + 1):
                    case.cmd(f"IF_REG {sq_head:03x} ffffffff {index:x} "
                             f"R {cq_tail:03x} {index:08x} ffffffff 0")
                case.cmd(f"IF_REG {sq_head:03x} ffffffff {head:x} TALLY {returned}")
                resume(case, queue, done)
                case.wait_records(queue, limit=RECORD_LIMIT)
                outcome(case, f"IF_TALLY {returned} 0 ", job, queue, addr, error_status, cluster)
                outcome(case, f"IF_TALLY {returned} 1 ", job, queue, addr, rerun_status, cluster)
            follow_up(case, queue, cluster)

            # Fault records and FAULT_TAIL are judged after the next job, so
            # that the record of a rerun has had time for its write response.
            if request == CTRL_QUIESCE and kind == "fill":
                find_record(case, rec, mask, 1, 1, f"IF_TALLY {returned} 0 ")
                find_record(case, rec, mask, 2, 2, f"IF_TALLY {returned} 1 ")
                case.cmd(f"IF_TALLY {returned} 1 TALLY reruns")
            else:
                find_record(case, rec, mask, 1)
            case.cmd(f"R_TALLY {gc.REG_FAULT_TAIL:03x} reruns {faults}")
        if cluster == 1:
            unfence(case)
    gc.finish(case)


def key_error_pair(case):
    """Both plane-0 key reads of a job fail on their first beat. The earlier
    one, on the other key read ID, is held until 20, 150 or 500 cycles after
    the later one has returned. The error that returned first stopped the
    job and must have its record; the other may have one."""
    latency = 100
    begin(case, len(clusters_of(case)) * len(PAIR_HOLDS), latency)
    case.fault_ring(64)
    queue = case.add_queue(0, sq_size=64, cq_size=64)
    case.program_queue(queue)
    shape = race_shape(case)
    for cluster in clusters_of(case):
        serve_cluster(case, cluster)
        for hold in PAIR_HOLDS:
            job = race_job(case, shape)
            case.place(queue, job, status=bm.ST_READ_ERROR, partial=True, cluster=cluster)
            case.expect_bytes(job.desc["out_base"], bytes([gc.SENTINEL]) * case.group * 2 * 128)
            earlier = gc.Case.key_addr(job, 0, 0, 0)
            later = gc.Case.key_addr(job, 1, 0, 0)
            case.cmd(f"ERR_RD {earlier:x} 64 {gc.AXI_SLVERR}")
            case.cmd(f"ERR_RD {later:x} 64 {gc.AXI_SLVERR}")
            case.cmd(f"HOLD_RD {earlier:x} 64 {latency + hold}")
            case.doorbell(queue)
            case.wait_records(queue, limit=RECORD_LIMIT)
            for beat, low, lpage in ((later, 1, 1), (earlier, 0, 0)):
                rec, mask = fault_record(case, job, gc.FC_KEY_READ, gc.FS_FETCH, beat, lpage, 0,
                                         cluster)
                find_record(case, rec, mask, low)
            case.cmd("ERR_CLEAR")
            case.cmd("RELEASE_RD")
            follow_up(case, queue, cluster)
        if cluster == 1:
            unfence(case)
    gc.finish(case)


def error_fence(case, kind):
    """Large build. The FENCE bit of cluster 0 is set 0 to 8 cycles after a
    key read error or an invalid fill returned. The record of that error on
    cluster 0 must be written in every case. The error is left in place, so
    the job retires with the error status on cluster 0 or, once dispatched
    again, on cluster 1, and FENCE_STATUS follows within the drain limit."""
    begin(case, len(ERROR_DELAYS))
    case.fault_ring(64)
    queue = case.add_queue(0, sq_size=64, cq_size=64)
    case.program_queue(queue)
    shape = race_shape(case)
    error_status = bm.ST_FAULT if kind == "fill" else bm.ST_READ_ERROR
    for delay in ERROR_DELAYS:
        job = race_job(case, shape)
        if kind == "fill":
            ppns = [int(p) for p in case.rng.choice(POOL, size=2, replace=False)]
            bt_over = {0: (job.tenant & 0xFF) << 23 | ppns[0]}
            case.place(queue, job, status=error_status, partial=True, ppns=ppns,
                       bt_over=bt_over, record=False, outputs=False)
        else:
            case.place(queue, job, status=error_status, partial=True, record=False,
                       outputs=False)
        addr = take_record(queue)
        beat, cause, source, lpage, entry = error_target(case, job, kind)
        if kind != "fill":
            case.cmd(f"ERR_RD {beat:x} 64 {gc.AXI_SLVERR}")
        case.write(gc.REG_IRQ_ENABLE, gc.IRQ_FENCE)
        case.write(gc.REG_IRQ_CAUSE, ALL_CAUSES)
        case.cmd(f"WATCH 0 {job.desc['kv_base']:x} {POOL * 192 * job.head_dim}")
        case.cmd(f"WATCH 0 {job.desc['q_base']:x} {2 * job.head_dim * case.group}")
        case.cmd(f"WATCH 0 {job.desc['bt_base']:x} 64")
        case.cmd("ARM_IRQ")
        case.doorbell(queue)
        stop_after(case, 1, delay, REG_FENCE, 0x1, [(beat, 64)])
        case.poll(REG_FENCE_STATUS, 0x1, 0x1, 5000)
        case.cmd(f"FENCE_DRAIN {DRAIN_LIMIT} 0")
        case.write(gc.REG_IRQ_CAUSE, ALL_CAUSES)
        case.write(gc.REG_IRQ_ENABLE, ALL_CAUSES)
        case.wait_records(queue, limit=RECORD_LIMIT)
        rec, mask = fault_record(case, job, cause, source, beat, lpage, entry, 0)
        find_record(case, rec, mask, 1)
        either_outcome(case, job, queue, addr, error_status, error_status, None)
        case.cmd("ERR_CLEAR")
        unfence(case)
        follow_up(case, queue, 0)
    gc.finish(case)


def key_error_after_stop(case, request):
    """Both plane-0 key reads of a job fail on their first beat. The later
    issued one returns first and the stop is accepted 0 to 8 cycles after it.
    The earlier one is held until 300 cycles after that. The error that
    returned before the stop must have its record, and the one that returned
    after it must have none."""
    latency = 100
    hold = 300
    begin(case, len(clusters_of(case)) * len(ERROR_DELAYS), latency)
    case.fault_ring(64)
    queue = case.add_queue(0, sq_size=64, cq_size=64)
    case.program_queue(queue)
    q = queue.index
    shape = race_shape(case)
    done = QS_ABORT_DONE if request == CTRL_ABORT else QS_QUIESCE_DONE
    for cluster in clusters_of(case):
        serve_cluster(case, cluster)
        for delay in ERROR_DELAYS:
            job = race_job(case, shape)
            case.place(queue, job, status=bm.ST_READ_ERROR, partial=True, record=False,
                       outputs=False)
            addr = take_record(queue)
            earlier = gc.Case.key_addr(job, 0, 0, 0)
            later = gc.Case.key_addr(job, 1, 0, 0)
            case.cmd(f"ERR_RD {earlier:x} 64 {gc.AXI_SLVERR}")
            case.cmd(f"ERR_RD {later:x} 64 {gc.AXI_SLVERR}")
            case.cmd(f"HOLD_RD {earlier:x} 64 {latency + hold}")
            case.doorbell(queue)
            stop_after(case, 1, delay, qreg(q, gc.Q_CTRL), CTRL_ENABLE | request, [(later, 64)])
            case.poll(qreg(q, gc.Q_STATUS), done, done, 5000)
            case.cmd(f"DRAIN {DRAIN_LIMIT}")
            case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 5000)
            rec, mask = fault_record(case, job, gc.FC_KEY_READ, gc.FS_FETCH, later, 1, 0,
                                     cluster)
            find_record(case, rec, mask, 1)
            rec, mask = fault_record(case, job, gc.FC_KEY_READ, gc.FS_FETCH, earlier, 0, 0,
                                     cluster)
            value = int.from_bytes(rec, "little")
            bits = int.from_bytes(mask, "little")
            case.cmd(f"REC_FIND {case.fault_base:x} {case.fault_size} 0 0 "
                     f"{value:064x} {bits:064x}")
            case.cmd("ERR_CLEAR")
            case.cmd("RELEASE_RD")
            case.read(qreg(q, gc.Q_SQ_HEAD), job.sq_index + 1)
            case.read(qreg(q, gc.Q_CQ_TAIL), job.sq_index + 1)
            either_outcome(case, job, queue, addr, bm.ST_READ_ERROR, bm.ST_ABORTED, cluster)
            resume(case, queue, done)
            follow_up(case, queue, cluster)
        if cluster == 1:
            unfence(case)
    gc.finish(case)


for name, function, title in (
    ("top_stop_writeback_abort", writeback_abort,
     "abort swept across writeback's first accumulator chunk"),
    ("top_stop_writeback_quiesce", writeback_quiesce,
     "quiesce swept across writeback's first accumulator chunk"),
    ("top_stop_writeback_fence_large", writeback_fence,
     "cluster fence swept across writeback's first accumulator chunk"),
    ("top_stop_key_error_abort", lambda case: error_race(case, "key", CTRL_ABORT),
     "abort accepted 0 to 8 cycles after a key read error"),
    ("top_stop_key_error_quiesce", lambda case: error_race(case, "key", CTRL_QUIESCE),
     "quiesce accepted 0 to 8 cycles after a key read error"),
    ("top_stop_value_error_abort", lambda case: error_race(case, "value", CTRL_ABORT),
     "abort accepted 0 to 8 cycles after a value read error"),
    ("top_stop_query_error_abort", lambda case: error_race(case, "query", CTRL_ABORT),
     "abort accepted 0 to 8 cycles after a query read error"),
    ("top_stop_entry_invalid_abort", lambda case: error_race(case, "fill", CTRL_ABORT),
     "abort accepted 0 to 8 cycles after a fill with an invalid entry"),
    ("top_stop_entry_invalid_quiesce", lambda case: error_race(case, "fill", CTRL_QUIESCE),
     "quiesce accepted 0 to 8 cycles after a fill with an invalid entry"),
    ("top_stop_fill_read_abort", lambda case: error_race(case, "fill_read", CTRL_ABORT),
     "abort accepted 0 to 8 cycles after a block-table fill read error"),
    ("top_stop_key_error_fence_large", lambda case: error_fence(case, "key"),
     "cluster fence set 0 to 8 cycles after a key read error"),
    ("top_stop_entry_invalid_fence_large", lambda case: error_fence(case, "fill"),
     "cluster fence set 0 to 8 cycles after a fill with an invalid entry"),
    ("top_stop_key_error_after_abort", lambda case: key_error_after_stop(case, CTRL_ABORT),
     "key read errors returned before and after an abort"),
    ("top_stop_key_error_pair", key_error_pair,
     "two key read errors returned out of issue order"),
):
    register(name, function, title)
