#!/usr/bin/env python3
# ============================================================================
# cases_verif.py : quiesce with a held record write
# ============================================================================

import bsk_model as bm
import gen_cases as gc
from gen_cases import qreg

# ============================================================================
# Registers and fields
# ============================================================================

CTRL_ENABLE      = 0x1
CTRL_QUIESCE     = 0x2
CTRL_ABORT       = 0x4

QS_ENABLED       = 0x01
QS_BUSY          = 0x02
QS_QUIESCE_DONE  = 0x04
QS_ABORT_DONE    = 0x08
QS_STOPPED       = 0x10

IRQ_QUIESCE_DONE = 1 << 9
IRQ_ABORT_DONE   = 1 << 10
IRQ_QUEUE_IDLE   = 1 << 17

# The host sees a done bit set at once on its first read after the QCTRL
# write. RDRAIN adds 40 cycles for the poll loop, so the bound is 60 cycles.
PERF_JOBS        = 6

AT_ONCE          = 20
STALL_CYCLES     = 3000

# ============================================================================
# Script helpers
# ============================================================================


def quiesce_at_once(case, queue):
    """Quiesce a queue whose job is no longer stopped by it, and require the
    done bit before the record write has moved."""
    q = queue.index
    case.cmd("UNTRACK")
    case.cmd("MARK")
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
    case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 200)
    case.cmd(f"RDRAIN quiesce {AT_ONCE}")
    case.read(gc.REG_IRQ_CAUSE, IRQ_QUIESCE_DONE, IRQ_QUIESCE_DONE)


def record_still_held(case, queue):
    """Busy stays set, no record and no completion cause while the write
    channel holds the record."""
    q = queue.index
    case.read(qreg(q, gc.Q_STATUS), QS_BUSY, QS_BUSY)
    case.read(qreg(q, gc.Q_CQ_TAIL), 0)
    case.read(gc.REG_IRQ_CAUSE, 0, 1 << q)


def release_and_check(case, queue, record_count, out_regions):
    """Open the write channel, then the record lands once and nothing else
    is written to the ring or the rows."""
    q = queue.index
    case.cmd("CFG wstall 0")
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 20000)
    case.read(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE | QS_BUSY)
    case.read(qreg(q, gc.Q_CQ_TAIL), record_count)
    case.read(qreg(q, gc.Q_SQ_HEAD), record_count)
    case.read(gc.REG_IRQ_CAUSE, 1 << q, 1 << q)
    case.cmd(f"FORBID_WR {queue.cq_base:x} {32 * queue.cq_size}")
    for base, size in out_regions:
        case.cmd(f"FORBID_WR {base:x} {size}")
    case.cmd(f"WAIT {STALL_CYCLES}")
    case.cmd("ALLOW")


def next_job_in_order(case, queue, make_job):
    """The queue resumes and its next record follows in the ring."""
    q = queue.index
    case.write(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.place(queue, make_job())
    case.doorbell(queue)
    case.wait_records(queue)
    case.read(qreg(q, gc.Q_CQ_TAIL), queue.cq_index)
    case.read(qreg(q, gc.Q_SQ_HEAD), queue.sq_tail)


def rows_of(job):
    return (job.desc["out_base"], job.group_size * 2 * job.head_dim)


def last_burst(job):
    """Rows go out in bursts of at most 16 beats from a 4 KiB aligned base."""
    base, size = rows_of(job)
    start = (size - 1) // 1024 * 1024
    return (base + start, size - start)

# ============================================================================
# Cases
# ============================================================================


def case_quiesce_record_wait(case):
    """Every output response of the queue's only job has returned and its
    record waits on AWREADY and WREADY low for 3,000 cycles when the quiesce
    arrives."""
    gc.start(case)
    queue = case.add_queue(3, sq_size=4, cq_size=4)
    case.program_queue(queue)
    job = gc.random_job(case, 64, 8, 170, bits=10)
    case.place(queue, job)
    out, size = rows_of(job)

    # rows written, their responses held until the channel is stalled
    case.cmd(f"HOLD_WR {out:x} {size} 0")
    case.doorbell(queue)
    case.cmd("WAIT_AW {:x} {} 200000".format(*last_burst(job)))
    case.cmd("WAIT 200")
    case.cmd("CFG wstall 1")
    case.cmd("RELEASE_WR")
    case.cmd("WAIT 300")
    record_still_held(case, queue)

    # quiesce with the record held
    quiesce_at_once(case, queue)
    case.cmd(f"WAIT {STALL_CYCLES}")
    record_still_held(case, queue)
    case.read(qreg(queue.index, gc.Q_SQ_HEAD), 1)

    release_and_check(case, queue, 1, [rows_of(job)])
    next_job_in_order(case, queue, lambda: gc.random_job(case, 64, 8, 130, bits=10))
    gc.finish(case)


def case_quiesce_records_queued(case):
    """Two queues have finished writeback and both records wait on AWREADY
    and WREADY low, one of them behind the other in the block. Both queues
    are quiesced and both done bits must be set at once. The small build
    holds one job, so only the large build can queue two records."""
    gc.start(case)
    queues = [case.add_queue(1, sq_size=4, cq_size=4), case.add_queue(6, sq_size=4, cq_size=4)]
    jobs = []
    for queue in queues:
        case.program_queue(queue)
        job = gc.random_job(case, 64, 16, 150, bits=10)
        case.place(queue, job)
        jobs.append(job)
        case.cmd("HOLD_WR {:x} {} 0".format(*rows_of(job)))

    # both jobs write their rows, every response held
    for queue, job in zip(queues, jobs):
        case.doorbell(queue)
        case.cmd("WAIT_AW {:x} {} 200000".format(*last_burst(job)))
    case.cmd("WAIT 200")
    case.cmd("CFG wstall 1")
    case.cmd("RELEASE_WR")
    case.cmd("WAIT 300")
    for queue in queues:
        record_still_held(case, queue)

    # quiesce both queues with both records held
    for queue in queues:
        quiesce_at_once(case, queue)
    case.cmd(f"WAIT {STALL_CYCLES}")
    for queue in queues:
        record_still_held(case, queue)

    case.cmd("CFG wstall 0")
    for queue in queues:
        release_and_check(case, queue, 1, [rows_of(job) for job in jobs])
    for queue in queues:
        next_job_in_order(case, queue, lambda: gc.random_job(case, 64, 16, 100, bits=10))
    gc.finish(case)


def case_quiesce_error_record_wait(case):
    """The queue's only job is stopped by a plane-0 key read error, and its
    READ_ERROR record waits on AWREADY and WREADY low when the quiesce
    arrives. The job retires with its error and is not returned to the ring."""
    gc.setup_faults(case)
    queue = case.add_queue(5, sq_size=4, cq_size=4)
    case.program_queue(queue)
    q = queue.index
    job = gc.random_job(case, 128, 8, 300)
    case.place(queue, job, status=bm.ST_READ_ERROR, partial=True)
    address = gc.Case.key_addr(job, 1, 0, 2)
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_SLVERR}")
    case.expect_fault(0, job.tag, gc.FC_KEY_READ, q, gc.FS_FETCH, address=address,
                      lpage=1, entry=0)

    # error, then every read of the job returns
    out, size = rows_of(job)
    case.cmd(f"FORBID_WR {out:x} {size}")
    case.cmd("CFG wstall 1")
    case.doorbell(queue)
    case.poll(gc.REG_IRQ_CAUSE, gc.IRQ_FAULT, gc.IRQ_FAULT, 200000)
    case.cmd("WAIT 2000")
    case.cmd("ERR_CLEAR")
    record_still_held(case, queue)
    case.read(gc.REG_FAULT_TAIL, 0)

    # quiesce with both records held
    quiesce_at_once(case, queue)
    case.cmd(f"WAIT {STALL_CYCLES}")
    record_still_held(case, queue)

    release_and_check(case, queue, 1, [rows_of(job)])
    case.read(gc.REG_FAULT_TAIL, 1)
    next_job_in_order(case, queue, lambda: gc.random_job(case, 128, 8, 200, bits=10))
    gc.finish(case)

def hold_final_planes(case, job, cycles):
    """Every read of the job's last key plane is held, so a request made
    after the first such read finds the job before writeback."""
    head_dim = job.head_dim
    first = None
    for lp in range((job.context_length + 63) // 64):
        plane = gc.Case.key_addr(job, lp, 11, 0)
        case.cmd(f"HOLD_RD {plane:x} {8 * head_dim} {cycles}")
        first = plane if first is None else first
    return first


def case_quiesce_abort_both(case):
    """Quiesce and abort are written together while the job's last key plane
    is held in flight. The abort applies and both done bits are set."""
    gc.start(case)
    gc.lookahead_off(case)
    queue = case.add_queue(2, sq_size=4, cq_size=4)
    case.program_queue(queue)
    q = queue.index
    job = gc.random_job(case, 128, 8, 5 * 64 - 20)
    case.place(queue, job, status=bm.ST_ABORTED, partial=True)
    plane = hold_final_planes(case, job, 400)
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {plane:x} {8 * 128} 100000")
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE | CTRL_ABORT)
    case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE | QS_ABORT_DONE,
              QS_QUIESCE_DONE | QS_ABORT_DONE, 5000)
    case.cmd("DRAIN 1000")
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 5000)
    case.read(qreg(q, gc.Q_CQ_TAIL), 1)
    case.read(qreg(q, gc.Q_SQ_HEAD), 1)
    case.read(gc.REG_IRQ_CAUSE, IRQ_QUIESCE_DONE | IRQ_ABORT_DONE,
              IRQ_QUIESCE_DONE | IRQ_ABORT_DONE)

    # the done bits clear by their own writes, and the queue runs again
    case.write(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE | QS_ABORT_DONE)
    case.read(qreg(q, gc.Q_STATUS), QS_ENABLED, 0x1F)
    case.cmd("RELEASE_RD")
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.place(queue, gc.random_job(case, 64, 8, 200, bits=10))
    case.doorbell(queue)
    case.wait_records(queue)
    gc.finish(case)


def case_queue_idle_cause(case):
    """IRQ_CAUSE.queue_idle is set when busy clears and the queue cannot go
    on by itself (ring empty, or enable cleared while the job runs), and not
    when its next descriptor is waiting."""
    gc.start(case)
    case.write(gc.REG_IRQ_ENABLE, IRQ_QUEUE_IDLE)
    queue = case.add_queue(4, sq_size=8, cq_size=8)
    case.program_queue(queue)
    q = queue.index

    # busy clears with a second descriptor waiting, whose reads are held
    first = gc.random_job(case, 64, 8, 100, bits=10)
    case.place(queue, first)
    second = gc.random_job(case, 64, 8, 200, bits=10)
    case.place(queue, second)
    second_pages = second.desc["kv_base"], 4096 * 192 * 64
    case.cmd("HOLD_RD {:x} {} 3000".format(*second_pages))
    case.doorbell(queue)
    case.poll(qreg(q, gc.Q_CQ_TAIL), 0xFFFFFFFF, 1, 200000)
    case.cmd("WAIT 100")
    case.read(gc.REG_IRQ_CAUSE, 0, IRQ_QUEUE_IDLE)
    case.cmd("IRQ 0")

    # ring empty after the second record
    case.wait_records(queue)
    case.read(gc.REG_IRQ_CAUSE, IRQ_QUEUE_IDLE, IRQ_QUEUE_IDLE)
    case.cmd("IRQ 1")
    case.write(gc.REG_IRQ_CAUSE, IRQ_QUEUE_IDLE)
    case.cmd("IRQ 0")

    # enable cleared while a job runs: it completes, the next one waits
    third = gc.random_job(case, 64, 8, 300, bits=10)
    case.place(queue, third)
    waiting = gc.random_job(case, 64, 8, 100, bits=10)
    case.place(queue, waiting)
    third_pages = third.desc["kv_base"], 4096 * 192 * 64
    case.cmd("HOLD_RD {:x} {} 1500".format(*third_pages))
    case.doorbell(queue)
    case.cmd("WAIT_AR {:x} {} 100000".format(*third_pages))
    case.write(qreg(q, gc.Q_CTRL), 0)
    case.poll(qreg(q, gc.Q_CQ_TAIL), 0xFFFFFFFF, 3, 200000)
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 20000)
    case.read(gc.REG_IRQ_CAUSE, IRQ_QUEUE_IDLE, IRQ_QUEUE_IDLE)
    case.read(qreg(q, gc.Q_SQ_HEAD), 3)
    case.cmd("WAIT 2000")
    case.read(qreg(q, gc.Q_SQ_HEAD), 3)
    case.read(qreg(q, gc.Q_STATUS), 0, QS_BUSY | QS_ENABLED)
    case.write(gc.REG_IRQ_CAUSE, IRQ_QUEUE_IDLE)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.wait_records(queue)
    case.read(gc.REG_IRQ_CAUSE, IRQ_QUEUE_IDLE, IRQ_QUEUE_IDLE)
    gc.finish(case)


def case_stop_idle_queue(case):
    """Quiesce and abort of an enabled queue that holds no job are done at
    once and write nothing. While a request is set a doorbell fetches no
    descriptor, and a 0 to 1 change of enable clears the done bits."""
    gc.start(case)
    queue = case.add_queue(7, sq_size=4, cq_size=4)
    case.program_queue(queue)
    q = queue.index
    case.cmd(f"FORBID_WR {queue.cq_base:x} {32 * queue.cq_size}")
    case.cmd(f"FORBID_RD {queue.sq_base:x} {128 * queue.sq_size}")

    seen = 0
    for request, done in ((CTRL_QUIESCE, QS_QUIESCE_DONE), (CTRL_ABORT, QS_ABORT_DONE)):
        seen |= done
        case.cmd("UNTRACK")
        case.cmd("MARK")
        case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | request)
        case.poll(qreg(q, gc.Q_STATUS), done, done, 200)
        case.cmd(f"RDRAIN {'quiesce' if request == CTRL_QUIESCE else 'abort'} {AT_ONCE}")
        case.read(qreg(q, gc.Q_STATUS), QS_ENABLED | seen, 0x1F)

    # a doorbell while the abort request is set fetches nothing
    job = gc.random_job(case, 64, 8, 150, bits=10)
    case.place(queue, job)
    case.doorbell(queue)
    case.cmd("WAIT 2000")
    case.read(qreg(q, gc.Q_SQ_HEAD), 0)
    case.read(qreg(q, gc.Q_STATUS), 0, QS_BUSY)
    case.read(qreg(q, gc.Q_CQ_TAIL), 0)

    # enable 0 then 1 clears both done bits, and the job runs
    case.write(qreg(q, gc.Q_CTRL), 0)
    case.read(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE | QS_ABORT_DONE, 0x1F)
    case.cmd("ALLOW")
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.read(qreg(q, gc.Q_STATUS), QS_ENABLED, QS_ENABLED | QS_QUIESCE_DONE | QS_ABORT_DONE | QS_STOPPED)
    case.wait_records(queue)
    gc.finish(case)

def case_stopped_queue_stays(case):
    """A failed record write stops the queue. Neither clearing ERROR nor
    writing enable as 1 again restarts it, only enable 0 then 1 does, and
    the next record goes to the entry that failed."""
    gc.setup_faults(case)
    queue = case.add_queue(1, sq_size=4, cq_size=4)
    case.program_queue(queue)
    q = queue.index
    failing = case.place(queue, gc.random_job(case, 64, 8, 120, bits=10), record=False)
    case.place(queue, gc.random_job(case, 64, 8, 160, bits=10))
    case.cmd(f"ERR_WR {queue.cq_base:x} 32 {gc.AXI_SLVERR}")
    case.expect_fault(0, failing.tag, gc.FC_RECORD_WRITE, q, gc.FS_WB, address=queue.cq_base,
                      lpage=0, entry=0)
    case.doorbell(queue)
    case.poll(qreg(q, gc.Q_STATUS), QS_STOPPED, QS_STOPPED, 2000000)
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 20000)
    case.cmd("ERR_CLEAR")
    case.read(qreg(q, gc.Q_CQ_TAIL), 0)
    case.read(qreg(q, gc.Q_SQ_HEAD), 1)
    case.read(gc.REG_ERROR, 1 << q, 0xFFFF)
    case.read(gc.REG_IRQ_CAUSE, gc.IRQ_RECORD_ERROR, gc.IRQ_RECORD_ERROR | (1 << q))

    # neither of these restarts the queue
    case.write(gc.REG_ERROR, 1 << q)
    case.cmd("WAIT 2000")
    case.read(qreg(q, gc.Q_SQ_HEAD), 1)
    case.read(qreg(q, gc.Q_STATUS), QS_ENABLED | QS_STOPPED, 0x1F)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.cmd("WAIT 2000")
    case.read(qreg(q, gc.Q_SQ_HEAD), 1)
    case.read(qreg(q, gc.Q_STATUS), QS_ENABLED | QS_STOPPED, 0x1F)

    # enable 0 then 1 restarts it, and the record lands in the failed entry
    case.write(qreg(q, gc.Q_CTRL), 0)
    case.read(qreg(q, gc.Q_STATUS), QS_STOPPED, 0x1F)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.read(qreg(q, gc.Q_STATUS), QS_ENABLED, QS_ENABLED | QS_STOPPED)
    case.wait_records(queue)
    case.read(qreg(q, gc.Q_SQ_HEAD), 2)
    case.read(gc.REG_FAULT_TAIL, 1)
    gc.finish(case)

def case_queue_reg_writes(case):
    """Ring registers are taken only while the queue is disabled and not
    busy, out-of-range sizes and indices are ignored, a size write zeroes its
    indices, and base bits below the alignment read back but are not used."""
    gc.start(case)
    queue = case.add_queue(0, sq_size=8, cq_size=8)
    q = queue.index
    other = case.small(128 * 8, 0x1000)

    # disabled and idle: size and base writes are taken
    case.program_queue(queue, enable=False)
    case.write(qreg(q, gc.Q_SQ_BASE_LO), queue.sq_base | 0x7F)
    case.write(qreg(q, gc.Q_CQ_BASE_LO), queue.cq_base | 0x1F)
    case.read(qreg(q, gc.Q_SQ_BASE_LO), queue.sq_base | 0x7F)
    case.read(qreg(q, gc.Q_CQ_BASE_LO), queue.cq_base | 0x1F)
    case.write(qreg(q, gc.Q_SQ_TAIL), 5)
    case.write(qreg(q, gc.Q_CQ_HEAD), 3)
    case.write(qreg(q, gc.Q_SQ_SIZE), queue.sq_size)
    case.write(qreg(q, gc.Q_CQ_SIZE), queue.cq_size)
    case.read(qreg(q, gc.Q_SQ_TAIL), 0)
    case.read(qreg(q, gc.Q_CQ_HEAD), 0)
    case.write(qreg(q, gc.Q_SQ_SIZE), 65537)
    case.write(qreg(q, gc.Q_CQ_SIZE), 65537)
    case.read(qreg(q, gc.Q_SQ_SIZE), queue.sq_size)
    case.read(qreg(q, gc.Q_CQ_SIZE), queue.cq_size)

    # indices at or above the ring size are ignored
    case.write(qreg(q, gc.Q_SQ_TAIL), queue.sq_size)
    case.write(qreg(q, gc.Q_CQ_HEAD), queue.cq_size)
    case.read(qreg(q, gc.Q_SQ_TAIL), 0)
    case.read(qreg(q, gc.Q_CQ_HEAD), 0)

    # enabled: ring writes are ignored, and jobs use the aligned bases
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.write(qreg(q, gc.Q_SQ_BASE_LO), other)
    case.write(qreg(q, gc.Q_SQ_SIZE), 4)
    case.write(qreg(q, gc.Q_CQ_SIZE), 4)
    case.read(qreg(q, gc.Q_SQ_BASE_LO), queue.sq_base | 0x7F)
    case.read(qreg(q, gc.Q_SQ_SIZE), queue.sq_size)
    case.read(qreg(q, gc.Q_CQ_SIZE), queue.cq_size)
    case.cmd(f"FORBID_RD {other:x} {128 * 8}")
    first = case.place(queue, gc.random_job(case, 64, 8, 400, bits=10))
    case.place(queue, gc.random_job(case, 64, 8, 120, bits=10))
    case.cmd(f"HOLD_RD {first.desc['kv_base']:x} {4096 * 192 * 64} 2000")
    case.doorbell(queue)

    # disabled but busy: still ignored, and the running job completes
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, QS_BUSY, 20000)
    case.write(qreg(q, gc.Q_CTRL), 0)
    case.write(qreg(q, gc.Q_CQ_BASE_LO), other)
    case.write(qreg(q, gc.Q_SQ_SIZE), 4)
    case.read(qreg(q, gc.Q_CQ_BASE_LO), queue.cq_base | 0x1F)
    case.read(qreg(q, gc.Q_SQ_SIZE), queue.sq_size)
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 200000)
    case.read(qreg(q, gc.Q_CQ_TAIL), 1)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.wait_records(queue)
    case.read(qreg(q, gc.Q_SQ_HEAD), 2)
    case.cmd("ALLOW")
    gc.finish(case)

def case_jobs_counter(case):
    """JOBS counts completion records of every status at their write
    response, not while a record is held, and PERF_CTRL clears it."""
    gc.setup_faults(case)
    queue = case.add_queue(3, sq_size=8, cq_size=8)
    case.program_queue(queue)
    q = queue.index
    jobs = gc.REG_PERF_BASE + 4 * PERF_JOBS

    # one good job, one DESC_ERROR and one READ_ERROR
    case.place(queue, gc.random_job(case, 64, 8, 150, bits=10))
    bad = gc.random_job(case, 64, 8, 100)
    case.place(queue, bad, status=bm.ST_DESC_ERROR, desc_over=dict(head_dim=96))
    failing = gc.random_job(case, 64, 8, 200)
    case.place(queue, failing, status=bm.ST_READ_ERROR, partial=True)
    address = gc.Case.key_addr(failing, 0, 0, 1)
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_SLVERR}")
    case.expect_fault(0, failing.tag, gc.FC_KEY_READ, q, gc.FS_FETCH, address=address,
                      lpage=0, entry=0)
    case.write(gc.REG_PERF_CTRL, 1)
    case.read(jobs, 0)
    case.doorbell(queue)
    case.wait_records(queue)
    case.cmd("ERR_CLEAR")
    case.read(jobs, 3)

    # a record held by the write channel is not counted yet
    job = gc.random_job(case, 64, 8, 130, bits=10)
    case.place(queue, job)
    out, size = last_burst(job)
    case.cmd(f"HOLD_WR {out:x} {size} 0")
    case.doorbell(queue)
    case.cmd(f"WAIT_AW {out:x} {size} 200000")
    case.cmd("WAIT 200")
    case.cmd("CFG wstall 1")
    case.cmd("RELEASE_WR")
    case.cmd("WAIT 1000")
    case.read(qreg(q, gc.Q_CQ_TAIL), 3)
    case.read(jobs, 3)
    case.cmd("CFG wstall 0")
    case.wait_records(queue)
    case.read(jobs, 4)

    # cleared at once
    case.write(gc.REG_PERF_CTRL, 1)
    case.read(jobs, 0)
    gc.finish(case)

def case_fault_write_error(case):
    """A failed fault record write stops the queue it names, advances
    nothing, leaves a RECORD_WRITE record in FAULT_LAST only, and the next
    fault record goes to the same entry."""
    gc.setup_faults(case, size=4)
    queue = case.add_queue(2, sq_size=4, cq_size=4)
    case.program_queue(queue)
    q = queue.index
    first = gc.random_job(case, 64, 8, 150)
    case.place(queue, first, status=bm.ST_READ_ERROR, partial=True)
    second = gc.random_job(case, 64, 8, 150)
    case.place(queue, second, status=bm.ST_READ_ERROR, partial=True)
    for job in (first, second):
        address = gc.Case.key_addr(job, 0, 0, 0)
        case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_SLVERR}")
    case.cmd(f"ERR_WR {case.fault_base:x} 32 {gc.AXI_SLVERR}")
    case.expect_fault(0, second.tag, gc.FC_KEY_READ, q, gc.FS_FETCH,
                      address=gc.Case.key_addr(second, 0, 0, 0), lpage=0, entry=0)

    # the failed fault record stops the queue
    case.doorbell(queue)
    case.poll(qreg(q, gc.Q_STATUS), QS_STOPPED, QS_STOPPED, 200000)
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 20000)
    case.read(qreg(q, gc.Q_SQ_HEAD), 1)
    case.read(qreg(q, gc.Q_CQ_TAIL), 1)
    case.read(gc.REG_FAULT_TAIL, 0)
    case.read(gc.REG_ERROR, 1 << q, 0xFFFF)
    case.read(gc.REG_IRQ_CAUSE, gc.IRQ_RECORD_ERROR | gc.IRQ_FAULT,
              gc.IRQ_RECORD_ERROR | gc.IRQ_FAULT)
    rec = bytearray(32)
    mask = bytearray([0xFF]) * 32
    rec[0:4] = gc.u32(first.tag)
    rec[4:8] = gc.u32(gc.FC_RECORD_WRITE | (q << 8))
    rec[8:16] = gc.u64(case.fault_base)
    mask[5] = 0x0F
    mask[16:24] = bytes(8)
    case.check_fault_last(rec, mask)

    # restart, and the next fault record takes the same entry
    case.cmd("ERR_CLEAR")
    case.cmd(f"ERR_RD {gc.Case.key_addr(second, 0, 0, 0):x} 64 {gc.AXI_SLVERR}")
    case.write(gc.REG_ERROR, 0xFFFF)
    case.write(gc.REG_IRQ_CAUSE, gc.IRQ_RECORD_ERROR | gc.IRQ_FAULT)
    case.write(qreg(q, gc.Q_CTRL), 0)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.wait_records(queue)
    case.poll(gc.REG_FAULT_TAIL, 0xFFFFFFFF, 1, 20000)
    case.read(qreg(q, gc.Q_STATUS), QS_ENABLED, 0x1F)
    case.read(gc.REG_IRQ_CAUSE, gc.IRQ_FAULT, gc.IRQ_RECORD_ERROR | gc.IRQ_FAULT)
    gc.finish(case)

def case_fault_ring_regs(case):
    """With FAULT_SIZE 0 no fault record is written and no overflow is
    reported. Out-of-range FAULT_SIZE and FAULT_HEAD writes are ignored, a
    size write zeroes head and tail, and the low 5 base bits are ignored."""
    gc.start(case)
    base = case.small(32 * 4, 0x1000)
    case.fault_base = base
    case.write(gc.REG_FAULT_BASE_LO, base | 0x1F)
    case.write(gc.REG_FAULT_BASE_HI, base >> 32)
    case.read(gc.REG_FAULT_SIZE, 0)
    queue = case.add_queue(6, sq_size=8, cq_size=8)
    case.program_queue(queue)
    q = queue.index

    jobs = []
    for n in range(3):
        job = gc.random_job(case, 64, 8, 130)
        case.place(queue, job, status=bm.ST_READ_ERROR, partial=True)
        case.cmd(f"ERR_RD {gc.Case.key_addr(job, 0, 0, 1):x} 64 {gc.AXI_SLVERR}")
        jobs.append(job)

    # no ring: the fault is produced, nothing is written
    case.cmd(f"FORBID_WR {base:x} {32 * 4}")
    case.write(qreg(q, gc.Q_SQ_TAIL), 1)
    case.wait_records(queue, 1)
    case.read(gc.REG_IRQ_CAUSE, gc.IRQ_FAULT, gc.IRQ_FAULT | gc.IRQ_FAULT_OVERFLOW)
    case.read(gc.REG_FAULT_STATUS, 0)
    case.read(gc.REG_FAULT_TAIL, 0)
    case.cmd("ALLOW")

    # size and head writes
    case.write(gc.REG_FAULT_SIZE, 65537)
    case.read(gc.REG_FAULT_SIZE, 0)
    case.write(gc.REG_FAULT_SIZE, 4)
    case.read(gc.REG_FAULT_SIZE, 4)
    case.read(gc.REG_FAULT_HEAD, 0)
    case.read(gc.REG_FAULT_TAIL, 0)
    case.write(gc.REG_FAULT_HEAD, 4)
    case.read(gc.REG_FAULT_HEAD, 0)
    case.write(gc.REG_FAULT_HEAD, 2)
    case.read(gc.REG_FAULT_HEAD, 2)

    # head 2: one entry is free, the next record overflows
    case.expect_fault(0, jobs[1].tag, gc.FC_KEY_READ, q, gc.FS_FETCH,
                      address=gc.Case.key_addr(jobs[1], 0, 0, 1), lpage=0, entry=0)
    # the bench checks writes by line, so entry 1 is checked by its content
    case.mem.fill(base + 32, 32, gc.SENTINEL)
    case.expect_bytes(base + 32, bytes([gc.SENTINEL]) * 32)
    case.cmd(f"FORBID_WR {base + 64:x} 64")
    case.write(qreg(q, gc.Q_SQ_TAIL), 2)
    case.wait_records(queue, 2)
    case.poll(gc.REG_FAULT_TAIL, 0xFFFFFFFF, 1, 20000)
    case.read(gc.REG_FAULT_STATUS, 0)
    case.write(qreg(q, gc.Q_SQ_TAIL), 3)
    case.wait_records(queue, 3)
    case.cmd("WAIT 200")
    case.read(gc.REG_FAULT_TAIL, 1)
    case.read(gc.REG_FAULT_STATUS, 1)
    case.read(gc.REG_IRQ_CAUSE, gc.IRQ_FAULT_OVERFLOW, gc.IRQ_FAULT_OVERFLOW)
    case.read(gc.REG_FAULT_LAST, jobs[2].tag)
    case.cmd("ALLOW")
    gc.finish(case)

def case_queue_strobes(case):
    """QCTRL takes only strobed bytes, and an unstrobed byte of a QSTATUS
    write clears nothing."""
    gc.start(case)
    queue = case.add_queue(5, sq_size=4, cq_size=4)
    case.program_queue(queue)
    q = queue.index
    ctrl = qreg(q, gc.Q_CTRL)
    status = qreg(q, gc.Q_STATUS)

    # a quiesce written with byte 0 unstrobed changes nothing
    case.cmd(f"WS {ctrl:03x} {CTRL_ENABLE | CTRL_QUIESCE:08x} e 0")
    case.read(ctrl, CTRL_ENABLE)
    case.cmd("WAIT 200")
    case.read(status, QS_ENABLED, 0x1F)

    # strobed, it is taken and done follows at once
    case.cmd(f"WS {ctrl:03x} {CTRL_ENABLE | CTRL_QUIESCE:08x} 1 0")
    case.read(ctrl, CTRL_ENABLE | CTRL_QUIESCE)
    case.poll(status, QS_QUIESCE_DONE, QS_QUIESCE_DONE, 200)

    # clearing done with byte 0 unstrobed clears nothing
    case.cmd(f"WS {status:03x} {QS_QUIESCE_DONE:08x} e 0")
    case.read(status, QS_ENABLED | QS_QUIESCE_DONE, 0x1F)
    case.cmd(f"WS {status:03x} {QS_QUIESCE_DONE:08x} 1 0")
    case.read(status, QS_ENABLED, 0x1F)

    # the queue runs once the request is cleared
    case.write(ctrl, CTRL_ENABLE)
    case.place(queue, gc.random_job(case, 64, 8, 90, bits=10))
    case.doorbell(queue)
    case.wait_records(queue)
    gc.finish(case)

# ============================================================================
# Registration
# ============================================================================


for _name, _function, _title in (
    ("top_quiesce_record_wait", case_quiesce_record_wait,
     "quiesce while the record write waits on the write channel"),
    ("top_quiesce_records_queued_large", case_quiesce_records_queued,
     "quiesce of two queues whose records wait behind each other"),
    ("top_quiesce_error_record_wait", case_quiesce_error_record_wait,
     "quiesce of an error-stopped job whose record write waits"),
    ("top_quiesce_abort_both", case_quiesce_abort_both,
     "quiesce and abort written together"),
    ("top_queue_idle_cause", case_queue_idle_cause, "queue_idle cause and its interrupt"),
    ("top_stop_idle_queue", case_stop_idle_queue, "quiesce and abort of a queue with no job"),
    ("top_stopped_queue_stays", case_stopped_queue_stays,
     "a queue stopped by a record write error restarts only on enable"),
    ("top_queue_reg_writes", case_queue_reg_writes,
     "ring register writes while enabled, busy or out of range"),
    ("top_jobs_counter", case_jobs_counter, "JOBS counter at record write responses"),
    ("top_fault_write_error", case_fault_write_error, "SLVERR on a fault record write"),
    ("top_fault_ring_regs", case_fault_ring_regs, "fault ring of size 0, size and head writes"),
    ("top_queue_strobes", case_queue_strobes, "strobed QCTRL and QSTATUS writes"),
):
    gc.register(_name, _function, _title)
