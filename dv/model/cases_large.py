# ============================================================================
# cases_large.py : four-cluster, two-port and cluster fence cases
# ============================================================================

import bsk_model as bm
import gen_cases as gc
from gen_cases import qreg, register

REG_FENCE        = 0x070
REG_FENCE_STATUS = 0x074
POOL             = 4096
ALL_CAUSES       = 0x3FFFF
FENCE_LIMIT      = 1000


def kv_size(job):
    return POOL * 192 * job.head_dim


def long_job(case, head_dim=128, ctx=2000, group_size=None):
    """Offset at its maximum, so with lookahead off key_beats is exact."""
    return gc.random_job(case, head_dim, group_size or case.group, ctx)


def queues(case, count, sq_size=8, cq_size=8):
    made = [case.add_queue(q, sq_size=sq_size, cq_size=cq_size) for q in range(count)]
    for queue in made:
        case.program_queue(queue)
    return made


def wait_reads(case, job, beats=200, limit=400000):
    case.cmd(f"RD_WINDOW {job.desc['kv_base']:x} {kv_size(job)}")
    case.cmd(f"WAIT_RD {beats} {limit}")


def record_address(queue, index):
    return queue.cq_base + 32 * (index % queue.cq_size)


def check_clusters(case, mask, addresses):
    case.cmd(f"REC_CLUSTERS {mask:x} {len(addresses)} "
             + " ".join(f"{a:x}" for a in addresses))


def watch_job(case, job, port):
    case.cmd(f"WATCH {port} {job.desc['kv_base']:x} {kv_size(job)}")
    case.cmd(f"WATCH {port} {job.desc['q_base']:x} {2 * job.head_dim * case.group}")


def fence(case, mask, timeout=400000):
    """Fence the clusters of mask and wait for their status bits."""
    case.write(REG_FENCE, mask)
    case.poll(REG_FENCE_STATUS, mask, mask, timeout)


def fence_measured(case, job, cluster):
    """Fence one cluster and time its drain from the job's last read beat on
    the cluster's port to the fence_done interrupt."""
    case.write(gc.REG_IRQ_ENABLE, gc.IRQ_FENCE)
    case.write(gc.REG_IRQ_CAUSE, ALL_CAUSES)
    watch_job(case, job, cluster % 2)
    case.cmd("ARM_IRQ")
    fence(case, 1 << cluster)
    case.cmd(f"FENCE_DRAIN {FENCE_LIMIT}")
    case.read(gc.REG_IRQ_CAUSE, gc.IRQ_FENCE, gc.IRQ_FENCE)
    case.write(gc.REG_IRQ_CAUSE, ALL_CAUSES)
    case.write(gc.REG_IRQ_ENABLE, ALL_CAUSES)


def unfence(case):
    """Return every cluster to service."""
    case.write(REG_FENCE, 0)
    case.read(REG_FENCE, 0)
    case.read(REG_FENCE_STATUS, 0, 0xF)

# ============================================================================
# Four clusters and two ports
# ============================================================================


def case_four_clusters(case):
    """Four queues start one job each, with different H, contexts, offsets and
    groups, so every cluster runs at once."""
    gc.start(case, latency=80)
    made = queues(case, 4)
    shapes = ((128, 16, 1500, 10.0, None), (64, 16, 900, None, None),
              (128, 11, 700, 6.0, None), (64, 16, 2100, 14.0, "prefill"))
    for queue, (head_dim, group_size, ctx, bits, kind) in zip(made, shapes):
        positions = None
        if kind == "prefill":
            positions = [ctx - 16 + i for i in range(group_size)]
        job = gc.random_job(case, head_dim, group_size, ctx, bits=bits, positions=positions)
        case.place(queue, job, cluster=None)
    for queue in made:
        case.doorbell(queue)
    for queue in made:
        case.wait_records(queue)
    check_clusters(case, 0xF, [record_address(q, 0) for q in made])
    gc.finish(case)


def case_two_ports(case):
    """Both read ports loaded, with their own latency and backpressure, so
    returns come out of order and interleave on each."""
    gc.start(case, latency=40, bp=25)
    case.cmd("CFG latency_p1 260")
    case.cmd("CFG bp_p1 40")
    made = queues(case, 4)
    for n in range(8):
        head_dim = (128, 64)[n % 2]
        ctx = int(case.rng.integers(300, 1200))
        bits = float(case.rng.uniform(6.0, 14.0))
        case.place(made[n % 4], gc.random_job(case, head_dim, case.group, ctx, bits=bits),
                   cluster=None)
    for queue in made:
        case.doorbell(queue)
    for queue in made:
        case.wait_records(queue)
    gc.finish(case)


def case_cluster_read_error(case):
    """A plane-0 key read error stops the job of one cluster while the other
    three run to their end."""
    gc.setup_faults(case)
    case.write(gc.REG_SET_FLAGS, 0x2)
    case.commit()
    made = queues(case, 4)
    bad = None
    for n, queue in enumerate(made):
        job = long_job(case, head_dim=(128, 64)[n % 2], ctx=1200 + 300 * n)
        if n == 2:
            case.place(queue, job, status=bm.ST_READ_ERROR, partial=True, cluster=None)
            bad = job
        else:
            case.place(queue, job, cluster=None, compare_key_beats=True)
    address = gc.Case.key_addr(bad, 9, 0, 5)
    case.cmd(f"ERR_RD {address:x} 64 {gc.AXI_SLVERR}")
    case.expect_fault(0, bad.tag, gc.FC_KEY_READ, 2, gc.FS_FETCH, address=address, lpage=9,
                      entry=0, cluster=None)
    for queue in made:
        case.doorbell(queue)
    for queue in made:
        case.wait_records(queue)
    case.read(gc.REG_FAULT_TAIL, 1)
    check_clusters(case, 0xF, [record_address(q, 0) for q in made])
    gc.finish(case)


def case_commit_busy(case):
    """A commit requested while every cluster is busy waits for all four jobs,
    which keep the settings they started with, and holds a fifth job back."""
    gc.setup_faults(case)
    made = queues(case, 5)
    # the tenant check is on for the first four jobs; job 0 meets a mismatch late
    for n in range(4):
        job = long_job(case, head_dim=64, ctx=2000 + 200 * n)
        if n == 0:
            pages = (job.context_length + 63) // 64
            ppns = [int(p) for p in case.rng.choice(POOL, size=pages, replace=False)]
            bad_page = pages - 3
            entry = (1 << 31) | (0x12 << 23) | ppns[bad_page]
            case.place(made[n], job, status=bm.ST_FAULT, partial=True, ppns=ppns,
                       bt_over={bad_page: entry}, cluster=None)
            case.expect_fault(0, job.tag, gc.FC_TENANT, 0, gc.FS_XLATE,
                              address=job.desc["bt_base"] + 4 * bad_page, lpage=bad_page,
                              entry=entry, cluster=None)
        else:
            case.place(made[n], job, cluster=None)
    # the fifth job carries the same kind of mismatch and must run with the
    # check off, so it may only start after the commit
    late = gc.random_job(case, 128, case.group, 500, bits=10)
    pages = (late.context_length + 63) // 64
    ppns = [int(p) for p in case.rng.choice(POOL, size=pages, replace=False)]
    entry = (1 << 31) | (0x12 << 23) | ppns[2]
    case.place(made[4], late, ppns=ppns, bt_over={2: entry}, cluster=None)
    for queue in made[:4]:
        case.doorbell(queue)
    for job in (j for q in made[:4] for j in q.jobs):
        wait_reads(case, job, beats=50)
    case.write(gc.REG_SET_FLAGS, 0x1)
    case.write(gc.REG_SET_RDLIMIT, 6)
    case.write(gc.REG_SET_BURSTCAP, 3)
    case.write(gc.REG_SET_COMMIT, 1)
    case.read(gc.REG_SET_COMMIT, 1, 1)
    case.read(gc.REG_ACT_FLAGS, 0x3)
    case.doorbell(made[4])
    case.cmd("WAIT 3000")
    case.read(gc.REG_SET_COMMIT, 1, 1)
    case.poll(gc.REG_SET_COMMIT, 1, 0, 2000000)
    case.read(gc.REG_IRQ_CAUSE, gc.IRQ_COMMIT, gc.IRQ_COMMIT)
    case.read(gc.REG_ACT_FLAGS, 0x1)
    case.read(gc.REG_ACT_FLAGS - 8, 6)
    case.read(gc.REG_ACT_FLAGS - 4, 3)
    case.cmd("CFG rdlimit 6")
    for queue in made:
        case.wait_records(queue)
    case.read(gc.REG_FAULT_TAIL, 1)
    gc.finish(case)


def case_bus_counters(case):
    """Key and value beat counters and the key windows of each port against
    the beats on the bus, jobs of two clusters on each port at once."""
    gc.start(case, latency=120, bp=10)
    made = queues(case, 4 if case.large else 2)
    jobs = []
    for n in range(4):
        head_dim = (128, 64)[n % 2]
        job = gc.random_job(case, head_dim, case.group, 900 + 150 * n, bits=(3.0, 5.0)[n % 2])
        case.place(made[n % len(made)], job, cluster=None)
        jobs.append(job)
    for job in jobs:
        case.cmd(f"KV_REGION {job.desc['kv_base']:x} {192 * job.head_dim} {POOL}")
    case.write(gc.REG_PERF_CTRL, 1)
    for queue in made:
        case.doorbell(queue)
    for queue in made:
        case.wait_records(queue)
    case.cmd("BUS_COUNTERS")
    gc.finish(case)

def case_perf_ports(case):
    """Four 4,096-token decode jobs, two clusters on each port, counters
    against the bus."""
    gc.start(case, latency=200, bp=0, timeout=20000000)
    made = queues(case, 4)
    jobs = []
    for queue in made:
        job = gc.perf_profile(case, "gqa", group=case.group)
        case.place(queue, job, cluster=None)
        jobs.append(job)
    for job in jobs:
        case.cmd(f"KV_REGION {job.desc['kv_base']:x} {192 * job.head_dim} {POOL}")
    case.write(gc.REG_PERF_CTRL, 1)
    for queue in made:
        case.doorbell(queue)
    for queue in made:
        case.wait_records(queue, limit=20000000)
    case.cmd("BUS_COUNTERS")
    gc.finish(case)

# ============================================================================
# Cluster fence
# ============================================================================


def case_fence_restart(case):
    """Fence the cluster of a running job: the job starts again on cluster 1
    and its output and record match an undisturbed run. Cluster 0 then
    returns to service and takes the next job."""
    gc.start(case, latency=100)
    gc.lookahead_off(case)
    queue = queues(case, 1)[0]
    job = long_job(case)
    case.place(queue, job, restart=True, compare_key_beats=True, cluster=1)
    after = gc.random_job(case, 64, case.group, 400, bits=10)
    case.place(queue, after, compare_key_beats=False, cluster=0)
    case.write(qreg(0, gc.Q_SQ_TAIL), 1)
    wait_reads(case, job, beats=600)
    case.cmd("WAIT 0 4000")
    fence_measured(case, job, 0)
    case.read(REG_FENCE, 0x1)
    case.wait_records(queue, 1)
    case.read(qreg(0, gc.Q_SQ_HEAD), 1)
    unfence(case)
    case.doorbell(queue)
    case.wait_records(queue)
    gc.finish(case)


def case_fence_all_busy(case):
    """Fence cluster 0 while every cluster is busy: its job waits in its ring
    until another cluster is free."""
    gc.start(case, latency=100)
    gc.lookahead_off(case)
    made = queues(case, 4)
    jobs = []
    for n, queue in enumerate(made):
        job = long_job(case, head_dim=(128, 64)[n % 2], ctx=1200 + 200 * n)
        case.place(queue, job, restart=True, compare_key_beats=True, cluster=None)
        jobs.append(job)
    for queue in made:
        case.doorbell(queue)
    for job in jobs:
        wait_reads(case, job, beats=100)
    fence(case, 0x1)
    case.read(gc.REG_IRQ_CAUSE, gc.IRQ_FENCE, gc.IRQ_FENCE)
    for queue in made:
        case.wait_records(queue)
    check_clusters(case, 0xE, [record_address(q, 0) for q in made])
    unfence(case)
    gc.finish(case)


def case_fence_writeback(case):
    """A fence that finds its job in writeback lets it retire on its own
    cluster, and the next job goes to cluster 1."""
    gc.start(case, latency=60)
    case.cmd("CFG wlatency 600")
    queue = queues(case, 1)[0]
    job = gc.random_job(case, 128, case.group, 900, bits=10)
    case.place(queue, job, cluster=0)
    after = gc.random_job(case, 64, case.group, 300, bits=10)
    case.place(queue, after, cluster=1)
    case.write(qreg(0, gc.Q_SQ_TAIL), 1)
    case.cmd(f"WAIT_AW {job.desc['out_base']:x} {2 * 128 * case.group} 2000000")
    case.write(REG_FENCE, 0x1)
    case.poll(REG_FENCE_STATUS, 0x1, 0x1, 400000)
    case.wait_records(queue, 1)
    case.doorbell(queue)
    case.wait_records(queue)
    unfence(case)
    gc.finish(case)


def case_fence_quiesce(case):
    """Fence and quiesce meet on one job: it returns to its ring, stays there
    while the quiesce holds, and runs on cluster 1 once it is released."""
    gc.start(case, latency=100)
    gc.lookahead_off(case)
    queue = queues(case, 1)[0]
    job = long_job(case, head_dim=64, ctx=2500)
    case.place(queue, job, restart=True, compare_key_beats=True, cluster=1)
    case.doorbell(queue)
    wait_reads(case, job, beats=400)
    case.write(gc.REG_IRQ_ENABLE, gc.IRQ_FENCE)
    case.write(gc.REG_IRQ_CAUSE, ALL_CAUSES)
    watch_job(case, job, 0)
    case.cmd("ARM_IRQ")
    case.write(qreg(0, gc.Q_CTRL), 0x3)
    case.write(REG_FENCE, 0x1)
    case.poll(REG_FENCE_STATUS, 0x1, 0x1, 400000)
    # DRAIN_CYCLES is compared with the bus here as well
    case.cmd(f"FENCE_DRAIN {FENCE_LIMIT} 1")
    case.poll(qreg(0, gc.Q_STATUS), 0x6, 0x4, 400000)
    case.read(qreg(0, gc.Q_SQ_HEAD), 0)
    case.read(qreg(0, gc.Q_CQ_TAIL), 0)
    case.write(gc.REG_IRQ_ENABLE, ALL_CAUSES)
    # no read of the job while the quiesce holds
    case.cmd(f"RD_WINDOW {job.desc['kv_base']:x} {kv_size(job)}")
    case.cmd("WAIT 4000")
    case.cmd("RD_CHECK 0")
    case.write(qreg(0, gc.Q_STATUS), 0x4)
    case.write(qreg(0, gc.Q_CTRL), 0x1)
    case.wait_records(queue)
    unfence(case)
    gc.finish(case)


def case_fence_three(case):
    """Three of four clusters fenced under load: every job finishes on
    cluster 3. With all four fenced nothing is dispatched, and clearing the
    fence returns them to service."""
    gc.start(case, latency=80)
    gc.lookahead_off(case)
    made = queues(case, 4)
    first = []
    for n, queue in enumerate(made):
        job = long_job(case, head_dim=(64, 128)[n % 2], ctx=800 + 100 * n)
        case.place(queue, job, restart=True, compare_key_beats=True, cluster=3)
        first.append(job)
        case.place(queue, gc.random_job(case, 64, case.group, 200 + 50 * n, bits=10),
                   cluster=3)
    for queue in made:
        case.write(qreg(queue.index, gc.Q_SQ_TAIL), 1)
    for job in first:
        wait_reads(case, job, beats=100)
    fence(case, 0x7)
    for queue in made:
        case.doorbell(queue)
    for queue in made:
        case.wait_records(queue)

    # every cluster fenced: the job is fetched but not started
    fence(case, 0xF)
    parked = gc.random_job(case, 128, case.group, 600, bits=10)
    case.place(made[1], parked, cluster=0)
    case.cmd(f"RD_WINDOW {parked.desc['kv_base']:x} {kv_size(parked)}")
    case.doorbell(made[1])
    case.cmd("WAIT 5000")
    case.cmd("RD_CHECK 0")
    case.read(qreg(1, gc.Q_CQ_TAIL), 2)
    unfence(case)
    case.wait_records(made[1])
    gc.finish(case)


for name, function, title in (
    ("top_four_clusters_large", case_four_clusters,
     "four jobs on four clusters with different shapes"),
    ("top_two_ports_large", case_two_ports,
     "both read ports with their own latency and backpressure"),
    ("top_cluster_read_error_large", case_cluster_read_error,
     "read error on one cluster while three run"),
    ("top_commit_busy_large", case_commit_busy,
     "settings commit with every cluster busy"),
    ("top_perf_ports_large", case_perf_ports,
     "bandwidth counters of both ports, four clusters"),
    ("top_bus_counters", case_bus_counters,
     "beat counters and key windows against the bus"),
    ("top_fence_restart_large", case_fence_restart,
     "fence mid-job, restart on another cluster, return to service"),
    ("top_fence_all_busy_large", case_fence_all_busy,
     "fence while every other cluster is busy"),
    ("top_fence_writeback_large", case_fence_writeback,
     "fence during writeback"),
    ("top_fence_quiesce_large", case_fence_quiesce,
     "fence with a quiesce of the same queue"),
    ("top_fence_three_large", case_fence_three,
     "three and then four clusters fenced"),
):
    register(name, function, title)
