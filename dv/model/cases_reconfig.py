#!/usr/bin/env python3
# ============================================================================
# cases_reconfig.py : append, invalidate and quiesce cases
# ============================================================================

from contextlib import contextmanager

import numpy as np

import bsk_append as ba
import bsk_model as bm
import gen_cases as gc
from gen_cases import qreg

# ============================================================================
# Registers and fields
# ============================================================================

REG_INV_BASE_LO  = 0x060
REG_INV_BASE_HI  = 0x064
REG_INV_COUNT    = 0x068
REG_INV_CMD      = 0x06C
REG_APPEND_COUNT = 0x0C0

INV_RANGE        = 0x1
INV_ALL          = 0x2
INV_BUSY         = 0x1
INV_PENDING      = 0x2

CTRL_ENABLE      = 0x1
CTRL_QUIESCE     = 0x2
CTRL_ABORT       = 0x4

QS_BUSY          = 0x02
QS_QUIESCE_DONE  = 0x04
QS_ABORT_DONE    = 0x08
QS_FENCE_WAIT    = 0x20

IRQ_QUIESCE_DONE = 1 << 9
IRQ_ABORT_DONE   = 1 << 10
IRQ_INVALIDATE   = 1 << 12

DRAIN_LIMIT      = 1000
POOL             = 4096

# ============================================================================
# Script helpers
# ============================================================================


@contextmanager
def disturbance(case):
    """Lines written inside are left out of the +calm reference run."""
    first = len(case.script)
    yield
    case.script[first:] = ["D " + line for line in case.script[first:]]


def stream(case, beats):
    for data, last in beats:
        case.cmd(f"BEAT {int.from_bytes(data, 'little'):0128x} {int(last)}")


def pace(case):
    """Fault records are written one at a time and four more may wait, so
    packets that fault are spaced to keep every record."""
    case.cmd("STREAM_IDLE 20000")
    case.cmd("WAIT 200")


def invalidate(case, base=None, count=1, every=False):
    if every:
        case.write(REG_INV_CMD, INV_ALL)
        return
    case.write(REG_INV_BASE_LO, base)
    case.write(REG_INV_BASE_HI, base >> 32)
    case.write(REG_INV_COUNT, count)
    case.write(REG_INV_CMD, INV_RANGE)


def wait_invalidate(case, limit=20000):
    case.poll(REG_INV_CMD, INV_BUSY | INV_PENDING, 0, limit)


def drained(case, regions):
    """Track the affected regions, then the request follows."""
    case.cmd("UNTRACK")
    for base, size in regions:
        case.cmd(f"TRACK {base:x} {size}")
    case.cmd("MARK")


def job_regions(job):
    head_dim = job.head_dim
    return [(job.desc["kv_base"], POOL * 192 * head_dim),
            (job.desc["bt_base"], 4 * max(job.desc["bt_length"], 16) + 64),
            (job.desc["q_base"], 16 * 2 * head_dim)]


def set_record_cluster(case, queue, cluster):
    """The last record expected of a queue gets another cluster field."""
    addr = queue.cq_base + 32 * ((queue.cq_index - 1) % queue.cq_size)
    for n, (where, data, mask) in enumerate(case.expect):
        if where == addr:
            data = bytearray(data)
            data[6] = cluster
            case.expect[n] = (where, bytes(data), mask)


def dump_queue(case, queue, jobs):
    for job in jobs:
        case.cmd(f"DUMP {job.desc['out_base']:x} {job.group_size * 2 * job.head_dim}")
    case.cmd(f"DUMP {queue.cq_base:x} {32 * queue.cq_index}")


def finish_compared(case):
    case.cmd("D CHECK")
    case.cmd("END")


def expect_append_fault(case, index, header, cause, address=None, lpage=None, entry=0):
    return case.expect_fault(index, header.tag, cause, ba.QUEUE_APPEND, ba.FS_APPEND,
                             address=address, lpage=lpage, entry=entry,
                             cluster=ba.CLUSTER_NONE)

# ============================================================================
# Sequences shared by jobs and append packets
# ============================================================================


class Sequence:
    """One KV sequence: pages, block table and the rows appended to it."""

    def __init__(self, case, head_dim, pages, tenant=0x11, ppns=None, bt_length=None,
                 kv_base=None):
        rng = case.rng
        self.head_dim = head_dim
        self.tenant = tenant
        self.kv_base = kv_base if kv_base is not None else case.region(POOL * 192 * head_dim)
        self.bt_length = bt_length if bt_length is not None else max(pages, 16)
        self.bt_base = case.small(4 * self.bt_length + 64, 64)
        if ppns is None:
            ppns = [int(p) for p in rng.choice(POOL, size=pages, replace=False)]
        self.ppns = list(ppns)
        self.entries = {lp: ba.entry_word(ppn, tenant) for lp, ppn in enumerate(self.ppns)}
        self.keys = rng.integers(-2048, 2048, size=(pages * 64, head_dim))
        self.values = rng.integers(-2048, 2048, size=(pages * 64, head_dim))
        self.initial = (self.keys.copy(), self.values.copy())
        self.writes = []          # (ppn, token, krow, vrow) in stream order
        self.unspecified = []     # (ppn, token)
        self.untouched = []       # tokens no packet may write in any page
        self.tags = 0
        case.sequences = getattr(case, "sequences", 0) + 1
        self.number = case.sequences

    def job(self, case, context_length, group_size=8, positions=None, bits=None,
            q_range=512):
        job = gc.random_job(case, self.head_dim, group_size, context_length, bits=bits,
                            positions=positions, q_range=q_range)
        job.keys = self.keys.copy()
        job.values = self.values.copy()
        job.tenant = self.tenant
        return job

    def place(self, case, queue, job, fence=None, **options):
        over = dict(bt_base=self.bt_base, kv_base=self.kv_base, bt_length=self.bt_length)
        if fence is not None:
            over.update(append_fence_en=1, append_fence=fence)
        return case.place(queue, job, desc_over=over, ppns=self.ppns, **options)

    def header(self, token_index, tag=None, **over):
        self.tags += 1
        fields = dict(bt_base=self.bt_base, kv_base=self.kv_base, token=token_index,
                      bt_length=self.bt_length,
                      tag=tag if tag is not None else 0xA5000000 | (self.number << 12) | self.tags,
                      head_dim=self.head_dim, tenant=self.tenant)
        fields.update(over)
        return ba.Header(**fields)

    def append(self, case, token, header=None, write=True):
        """New rows for a token, and the packet that carries them. Jobs made
        afterwards see the new rows."""
        krow = case.rng.integers(-2048, 2048, size=self.head_dim)
        vrow = case.rng.integers(-2048, 2048, size=self.head_dim)
        header = header or self.header(token)
        if write:
            self.keys[token] = krow
            self.values[token] = vrow
            self.writes.append((self.ppns[token // 64], token, krow, vrow))
        return header, ba.packet(header, krow, vrow, case.rng)

    def sectors(self, token):
        return ba.sector_addresses(self.kv_base, self.ppns[token // 64], self.head_dim, token)

    def hazard(self, case, token):
        case.cmd("HAZARD " + " ".join(f"{a:x}" for a in self.sectors(token)))

    def page(self, lp):
        size = 192 * self.head_dim
        return self.kv_base + self.ppns[lp] * size, size

    def finalize(self, case):
        """Initial memory image of the table and pages, and the expected
        sectors after every append."""
        keys, values = self.initial
        for lp, entry in self.entries.items():
            case.mem.write(self.bt_base + 4 * lp, gc.u32(entry))
        for lp, ppn in enumerate(self.ppns):
            case.write_page(self.kv_base, ppn, self.head_dim, keys[64 * lp:64 * lp + 64],
                            values[64 * lp:64 * lp + 64])
        lines = {}
        masks = {}

        def touch(addr):
            line = addr & ~63
            if line not in lines:
                lines[line] = bytearray(case.mem.read(line, 64))
                masks[line] = bytearray([0xFF]) * 64
            return line, addr - line

        zero = np.zeros(self.head_dim, dtype=np.int64)
        for ppn, token, krow, vrow in self.writes:
            for addr, data in ba.sector_writes(self.kv_base, ppn, self.head_dim, token, krow, vrow):
                line, start = touch(addr)
                lines[line][start:start + len(data)] = data
        for ppn, token in self.unspecified:
            for addr, data in ba.sector_writes(self.kv_base, ppn, self.head_dim, token, zero, zero):
                line, start = touch(addr)
                masks[line][start:start + len(data)] = bytes(len(data))
        for token in self.untouched:
            for ppn in self.ppns:
                for addr, _ in ba.sector_writes(self.kv_base, ppn, self.head_dim, token, zero, zero):
                    touch(addr)
        for line in sorted(lines):
            case.expect_bytes(line, bytes(lines[line]), bytes(masks[line]))


def finalize(case, *sequences):
    for sequence in sequences:
        sequence.finalize(case)


def remapped(case, old, lp, ppn):
    """The same sequence after the host moves logical page lp to ppn."""
    ppns = list(old.ppns)
    ppns[lp] = ppn
    new = Sequence(case, old.head_dim, len(ppns), tenant=old.tenant, ppns=ppns,
                   bt_length=old.bt_length, kv_base=old.kv_base)
    new.bt_base = old.bt_base
    rows = slice(64 * lp, 64 * lp + 64)
    fresh_keys, fresh_values = new.keys[rows].copy(), new.values[rows].copy()
    new.keys, new.values = old.keys.copy(), old.values.copy()
    new.keys[rows], new.values[rows] = fresh_keys, fresh_values
    new.initial = (new.keys.copy(), new.values.copy())
    return new


def finalize_remapped(case, old, new, lp):
    """Memory image before the host's rewrite: the old table and both pages."""
    new.entries = dict(old.entries)
    new.finalize(case)
    keys, values = old.initial
    case.write_page(old.kv_base, old.ppns[lp], old.head_dim, keys[64 * lp:64 * lp + 64],
                    values[64 * lp:64 * lp + 64])


def unused_ppn(case, *sequences):
    taken = set()
    for sequence in sequences:
        taken.update(sequence.ppns)
    while True:
        ppn = int(case.rng.integers(0, POOL))
        if ppn not in taken:
            return ppn

# ============================================================================
# Append
# ============================================================================


def case_append_fence(case):
    """Fenced jobs parked until the packets they need have been accepted."""
    gc.setup_faults(case, 16)
    queue = case.add_queue(0)
    case.program_queue(queue)
    wide = Sequence(case, 128, 4)
    narrow = Sequence(case, 64, 3)
    header, beats = wide.append(case, 150)
    wide.place(case, queue, wide.job(case, 200, bits=10), fence=1)
    case.doorbell(queue)
    case.poll(qreg(0, gc.Q_STATUS), QS_FENCE_WAIT | QS_BUSY, QS_FENCE_WAIT | QS_BUSY, 20000)
    case.read(REG_APPEND_COUNT, 0)
    wide.hazard(case, 150)
    stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    case.wait_records(queue)
    case.read(REG_APPEND_COUNT, 1)
    header, beats = narrow.append(case, 131)
    narrow.hazard(case, 131)
    stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    narrow.place(case, queue, narrow.job(case, 132, bits=8), fence=2)
    case.doorbell(queue)
    case.wait_records(queue)
    case.cmd("HEADERS 2")
    case.cmd("HAZARD_DONE")
    case.read(REG_APPEND_COUNT, 2)
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize(case, wide, narrow)
    gc.finish(case)


def case_append_race(case):
    """Token 4 streamed with its fill and writes held, then a fenced 5-token
    decode job, so the job's reads of sector 1 meet the packet in flight."""
    gc.setup_faults(case, 8)
    gc.lookahead_off(case)
    queue = case.add_queue(1)
    case.program_queue(queue)
    sequence = Sequence(case, 128, 1)
    header, beats = sequence.append(case, 4)
    job = sequence.job(case, 5)
    sequence.place(case, queue, job, fence=1, compare_key_beats=True)
    page, size = sequence.page(0)
    case.cmd(f"HOLD_RD {sequence.bt_base:x} 64 300")
    case.cmd(f"HOLD_WR {page:x} {size} 600")
    sequence.hazard(case, 4)
    stream(case, beats)
    case.doorbell(queue)
    case.cmd("STREAM_IDLE 20000")
    case.wait_records(queue)
    case.cmd("HAZARD_DONE")
    case.read(REG_APPEND_COUNT, 1)
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize(case, sequence)
    gc.finish(case)


def case_fork_append(case):
    """Tables A and B both map logical page 1 to ppn 7. Token 70 is streamed
    through A while a job on B reads its sector."""
    gc.setup_faults(case, 8)
    gc.lookahead_off(case)
    case.cmd("CFG latency 400")
    queue = case.add_queue(2)
    case.program_queue(queue)
    b = Sequence(case, 128, 2, ppns=[33, 7])
    a = Sequence(case, 128, 2, ppns=[51, 7], kv_base=b.kv_base)
    a.keys, a.values = b.keys, b.values
    a.initial = b.initial
    # token 70 is in B's sector 1 but past the positions of the first job
    first = b.job(case, 128, positions=[69] * 8)
    b.place(case, queue, first)
    header, beats = a.append(case, 70)
    second = b.job(case, 80)
    b.place(case, queue, second, fence=1)
    page, size = a.page(1)
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {page:x} {size} 40000")
    case.cmd(f"HOLD_RD {a.bt_base:x} 64 500")
    case.cmd(f"HOLD_WR {page:x} {size} 500")
    a.hazard(case, 70)
    stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    # no run of any job may issue while the packet is untranslated
    case.cmd(f"FORBID_RD {b.kv_base:x} {POOL * 192 * 128}")
    case.cmd("WAIT 300")
    case.cmd("ALLOW")
    case.wait_records(queue)
    case.cmd("HAZARD_DONE")
    case.read(REG_APPEND_COUNT, 1)
    b.writes = a.writes
    finalize(case, b)
    for lp, entry in a.entries.items():
        case.mem.write(a.bt_base + 4 * lp, gc.u32(entry))
    gc.finish(case)


def case_dropped_packet(case):
    """A packet through an invalid entry is dropped, its sector stays
    readable, a fence over it is met, and the resent packet lands."""
    gc.setup_faults(case, 16)
    queue = case.add_queue(0)
    case.program_queue(queue)
    reader = Sequence(case, 128, 3)
    broken = Sequence(case, 128, 3, ppns=reader.ppns, kv_base=reader.kv_base)
    broken.keys, broken.values, broken.initial = reader.keys, reader.values, reader.initial
    token = 2 * 64 + 9
    entry = ba.entry_word(reader.ppns[2], reader.tenant, valid=False)
    broken.entries[2] = entry

    # dropped packet, then a fenced job that reads the old token
    header, beats = broken.append(case, token, write=False)
    reader.place(case, queue, reader.job(case, 150, bits=10), fence=1)
    stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    case.doorbell(queue)
    case.wait_records(queue)
    expect_append_fault(case, 0, header, ba.FC_APPEND_XLATE,
                        address=broken.bt_base + 8, lpage=2, entry=entry)

    # the entry is repaired and invalidated, the packet resent
    fixed = ba.entry_word(reader.ppns[2], reader.tenant)
    case.cmd(f"MEMW {broken.bt_base + 8:x} {fixed:08x}")
    invalidate(case, broken.bt_base + 8, 1)
    wait_invalidate(case)
    header, beats = broken.append(case, token)
    stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    reader.place(case, queue, reader.job(case, 150, bits=10), fence=2)
    case.doorbell(queue)
    case.wait_records(queue)

    # more faulting packets than the in-flight table holds, then a good one
    bad = Sequence(case, 64, 1)
    bad.entries[0] = ba.entry_word(bad.ppns[0], bad.tenant, valid=False)
    for n in range(9):
        header, beats = bad.append(case, n, write=False)
        stream(case, beats)
        pace(case)
        expect_append_fault(case, 1 + n, header, ba.FC_APPEND_XLATE,
                            address=bad.bt_base, lpage=0, entry=bad.entries[0])
    good = Sequence(case, 64, 1)
    header, beats = good.append(case, 17)
    stream(case, beats)
    case.cmd("STREAM_IDLE 40000")
    case.cmd("WAIT 2000")
    case.cmd("HEADERS 12")
    case.read(REG_APPEND_COUNT, 12)
    case.read(gc.REG_FAULT_TAIL, 10)
    case.read(gc.REG_FAULT_STATUS, 0)
    finalize(case, reader, broken, bad, good)
    gc.finish(case)


def case_fence_park(case):
    """Queue 0's head job waits for a packet that follows queue 1's job."""
    gc.start(case)
    producer = case.add_queue(1)
    consumer = case.add_queue(0)
    case.program_queue(consumer)
    case.program_queue(producer)
    sequence = Sequence(case, 64, 2)
    other = Sequence(case, 128, 3)
    header, beats = sequence.append(case, 100)
    sequence.place(case, consumer, sequence.job(case, 101, bits=10), fence=1)
    case.doorbell(consumer)
    case.poll(qreg(0, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
    other.place(case, producer, other.job(case, 170, bits=10))
    other.place(case, producer, other.job(case, 190, bits=10))
    case.doorbell(producer)
    case.wait_records(producer)
    case.read(qreg(0, gc.Q_STATUS), QS_FENCE_WAIT | QS_BUSY | CTRL_ENABLE,
              QS_FENCE_WAIT | QS_BUSY | CTRL_ENABLE)
    case.read(qreg(0, gc.Q_CQ_TAIL), 0)
    stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    case.wait_records(consumer)
    case.read(qreg(0, gc.Q_STATUS), CTRL_ENABLE, 0x3F)
    finalize(case, sequence, other)
    gc.finish(case)


def case_append_malformed(case):
    """Short, long and ill-formed packets are dropped with APPEND_FORMAT,
    and the packets after them are parsed from their header."""
    gc.setup_faults(case, 16)
    queue = case.add_queue(0)
    case.program_queue(queue)
    wide = Sequence(case, 128, 2)
    narrow = Sequence(case, 64, 2)
    faults = []

    # tlast on beat 5 of 9, and on the header alone
    for token, cut in ((5, 5), (22, 1)):
        header, beats = wide.append(case, token, write=False)
        beats = beats[:cut]
        beats[-1] = (beats[-1][0], True)
        stream(case, beats)
        pace(case)
        faults.append(header)
        wide.unspecified.append((wide.ppns[0], token))

    # no tlast on beat 5 of 5, then two more beats up to a tlast
    header, beats = narrow.append(case, 70, write=False)
    beats[-1] = (beats[-1][0], False)
    beats += [(bytes(case.rng.integers(0, 256, 64, dtype=np.uint8)), False),
              (bytes(case.rng.integers(0, 256, 64, dtype=np.uint8)), True)]
    stream(case, beats)
    pace(case)
    faults.append(header)
    narrow.unspecified.append((narrow.ppns[1], 70))

    # header fields: head_dim, kv_base, bt_base, token
    for over in (dict(head_dim=96), dict(kv_base=wide.kv_base + 0x800),
                 dict(bt_base=wide.bt_base + 4), dict(token=bm.MAX_CONTEXT)):
        header = wide.header(40, **over)
        assert not header.well_formed()
        _, beats = wide.append(case, 40, header=header, write=False)
        stream(case, beats)
        pace(case)
        faults.append(header)
    wide.untouched.append(40)

    # good packets after them
    stream(case, wide.append(case, 41)[1])
    stream(case, narrow.append(case, 3)[1])
    case.cmd("STREAM_IDLE 40000")
    case.cmd("WAIT 2000")
    case.cmd(f"HEADERS {len(faults) + 2}")
    case.read(REG_APPEND_COUNT, len(faults) + 2)
    case.read(gc.REG_FAULT_TAIL, len(faults))
    case.read(gc.REG_FAULT_STATUS, 0)
    for index, header in enumerate(faults):
        expect_append_fault(case, index, header, ba.FC_APPEND_FORMAT, address=0)

    # a job reads the sector of the short packet's token without using it
    wide.place(case, queue, wide.job(case, 5))
    case.doorbell(queue)
    case.wait_records(queue)
    finalize(case, wide, narrow)
    gc.finish(case)


def case_append_write_error(case):
    """SLVERR on one key sector write: one APPEND_WRITE record, the other 23
    sectors written, the entry clears."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(0)
    case.program_queue(queue)
    sequence = Sequence(case, 128, 2)
    token = 64 + 13
    header, beats = sequence.append(case, token)
    failing = sequence.sectors(token)[3]
    case.cmd(f"ERR_WR {failing:x} 64 {gc.AXI_SLVERR}")
    stream(case, beats)
    case.cmd("STREAM_IDLE 20000")
    sequence.place(case, queue, sequence.job(case, token, bits=10))
    case.doorbell(queue)
    case.wait_records(queue)
    expect_append_fault(case, 0, header, ba.FC_APPEND_WRITE, address=failing,
                        lpage=1, entry=0)
    case.read(gc.REG_FAULT_TAIL, 1)
    case.read(REG_APPEND_COUNT, 1)
    sequence.finalize(case)
    # the memory model does not write a beat answered with an error
    line = failing & ~63
    for n, (where, data, mask) in enumerate(case.expect):
        if where == line:
            case.expect[n] = (where, case.mem.read(line, 64), mask)
    gc.finish(case)


def case_append_full_table(case):
    """Eight packets with their write responses held fill the in-flight
    table, so the ninth header waits."""
    gc.start(case)
    sequence = Sequence(case, 64, 2)
    case.cmd(f"HOLD_WR {sequence.kv_base:x} {POOL * 192 * 64} 0")
    for n in range(10):
        stream(case, sequence.append(case, 7 * n + 1)[1])
    case.cmd("WAIT 3000")
    case.cmd("HEADERS 8")
    case.read(REG_APPEND_COUNT, 8)
    case.cmd("RELEASE_WR")
    case.cmd("STREAM_IDLE 20000")
    case.cmd("WAIT 1000")
    case.cmd("HEADERS 10")
    case.read(REG_APPEND_COUNT, 10)
    finalize(case, sequence)
    gc.finish(case)


def case_append_reset(case):
    """Reset in the middle of a packet, then a packet whose header is
    offered in the first cycle after reset, then a reset with a packet's
    writes outstanding."""
    gc.start(case)
    sequence = Sequence(case, 128, 1)
    header, beats = sequence.append(case, 9, write=False)
    sequence.unspecified.append((sequence.ppns[0], 9))
    stream(case, beats[:3])
    case.cmd("WAIT 50")
    case.cmd("RESET 2")
    case.read(REG_APPEND_COUNT, 0)
    case.cmd("STREAM_PAUSE 1")
    stream(case, sequence.append(case, 30)[1])
    case.cmd("RESET_LAUNCH 3")
    case.cmd("STREAM_IDLE 20000")
    case.cmd("HEADERS 1")
    case.cmd("WAIT 1000")
    case.read(REG_APPEND_COUNT, 1)

    # reset with a packet's writes outstanding, then one more packet
    page, size = sequence.page(0)
    case.cmd(f"HOLD_WR {page:x} {size} 0")
    header, beats = sequence.append(case, 45, write=False)
    sequence.unspecified.append((sequence.ppns[0], 45))
    stream(case, beats)
    case.cmd(f"WAIT_AW {page:x} {size} 20000")
    case.cmd("RESET 2")
    case.cmd("RELEASE_WR")
    stream(case, sequence.append(case, 52)[1])
    case.cmd("STREAM_IDLE 20000")
    case.cmd("HEADERS 1")
    case.cmd("WAIT 1000")
    case.read(REG_APPEND_COUNT, 1)
    finalize(case, sequence)
    gc.finish(case)

def case_append_order(case):
    """Two packets for one token and a third for its neighbour in the same
    sector, the first packet's write responses held: the later bytes remain."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(3)
    case.program_queue(queue)
    sequence = Sequence(case, 128, 1)
    page, size = sequence.page(0)
    case.cmd(f"HOLD_WR {page:x} {size} 400")
    for token in (10, 10, 11):
        stream(case, sequence.append(case, token)[1])
    case.cmd("STREAM_IDLE 20000")
    sequence.place(case, queue, sequence.job(case, 12), fence=3)
    case.doorbell(queue)
    case.wait_records(queue)
    case.read(REG_APPEND_COUNT, 3)
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize(case, sequence)
    gc.finish(case)


def case_append_xlate_faults(case):
    """Packets past bt_length, through a tenant mismatch and past the pool
    limit give APPEND_XLATE. With the tenant check off the mismatch is
    written."""
    gc.setup_faults(case, 8)
    case.write(gc.REG_SET_POOL, 2048)
    case.commit()
    low = [int(p) for p in case.rng.choice(2048, size=2, replace=False)]
    sequence = Sequence(case, 64, 3, bt_length=3,
                        ppns=low + [2048 + int(case.rng.integers(0, 2048))])
    foreign = ba.entry_word(sequence.ppns[1], 0x12)
    beyond = ba.entry_word(sequence.ppns[2], sequence.tenant)
    sequence.entries[1] = foreign
    sequence.entries[2] = beyond
    faults = [(3 * 64 + 5, 3, 0), (64 + 20, 1, foreign), (2 * 64 + 63, 2, beyond)]
    for token, lp, entry in faults:
        header, beats = sequence.append(case, token, write=False)
        stream(case, beats)
        expect_append_fault(case, faults.index((token, lp, entry)), header, ba.FC_APPEND_XLATE,
                            address=sequence.bt_base + 4 * lp, lpage=lp, entry=entry)
    stream(case, sequence.append(case, 40)[1])
    case.cmd("STREAM_IDLE 20000")
    case.cmd("WAIT 1000")
    case.read(gc.REG_FAULT_TAIL, 3)
    case.write(gc.REG_SET_FLAGS, 0x1)
    case.commit()
    case.read(gc.REG_ACT_FLAGS, 0x1)
    stream(case, sequence.append(case, 64 + 21)[1])
    case.cmd("STREAM_IDLE 20000")
    case.cmd("WAIT 1000")
    case.read(REG_APPEND_COUNT, 5)
    case.read(gc.REG_FAULT_TAIL, 3)
    finalize(case, sequence)
    gc.finish(case)


def case_append_held_run(case):
    """An abort, then a quiesce, of a job whose runs are held behind a
    packet whose write responses are held."""
    gc.start(case)
    gc.lookahead_off(case)
    queue = case.add_queue(0, sq_size=8, cq_size=8)
    case.program_queue(queue)
    sequence = Sequence(case, 128, 2)
    page, size = sequence.page(1)
    # token 101 shares a sector with token 100, the last the first job sees
    aborted = sequence.job(case, 128, positions=[100] * 8)
    sequence.place(case, queue, aborted, status=bm.ST_ABORTED, partial=True)
    packets = [sequence.append(case, 101)[1], sequence.append(case, 102)[1]]
    quiesced = sequence.job(case, 128)
    sequence.place(case, queue, quiesced, fence=2, restart=True, compare_key_beats=True)

    for step, (request, done) in enumerate(((CTRL_ABORT, QS_ABORT_DONE),
                                            (CTRL_QUIESCE, QS_QUIESCE_DONE))):
        kind = "abort" if request == CTRL_ABORT else "quiesce"
        case.cmd(f"HOLD_WR {page:x} {size} 0")
        case.write(qreg(0, gc.Q_SQ_TAIL), step + 1)
        if step == 0:
            case.cmd(f"WAIT_AR {page:x} {size} 40000")
        sequence.hazard(case, 101 + step)
        stream(case, packets[step])
        case.cmd("STREAM_IDLE 20000")
        if step == 1:
            case.poll(qreg(0, gc.Q_STATUS), QS_BUSY | QS_FENCE_WAIT, QS_BUSY, 20000)
        case.cmd("WAIT 600")
        drained(case, job_regions(quiesced if step else aborted))
        case.write(qreg(0, gc.Q_CTRL), CTRL_ENABLE | request)
        case.poll(qreg(0, gc.Q_STATUS), done, done, 5000)
        case.cmd(f"RDRAIN {kind} {DRAIN_LIMIT}")
        case.poll(qreg(0, gc.Q_STATUS), QS_BUSY, 0, 5000)
        case.read(qreg(0, gc.Q_CQ_TAIL), 1)
        case.cmd("RELEASE_WR")
        case.cmd("WAIT 1000")
        case.cmd("HAZARD_DONE")
        case.write(qreg(0, gc.Q_STATUS), done)
        case.write(qreg(0, gc.Q_CTRL), CTRL_ENABLE)
    case.wait_records(queue)
    case.read(REG_APPEND_COUNT, 2)
    finalize(case, sequence)
    gc.finish(case)


def case_append_decode(case):
    """Three sequences grow by one token a packet while fenced decode jobs
    on three queues read each sequence up to its newest token."""
    gc.setup_faults(case, 8)
    rng = case.rng
    queues = [case.add_queue(q, sq_size=16, cq_size=16) for q in (1, 4, 7)]
    for queue in queues:
        case.program_queue(queue)
    sequences = [Sequence(case, 128, 3), Sequence(case, 64, 3), Sequence(case, 128, 2)]
    lengths = [int(rng.integers(60, 100)), int(rng.integers(120, 150)), 64 - 6]
    packets = 0
    for step in range(18):
        pick = int(rng.integers(0, 3))
        sequence, queue = sequences[pick], queues[pick]
        stream(case, sequence.append(case, lengths[pick])[1])
        lengths[pick] += 1
        packets += 1
        if rng.random() < 0.6 and len(queue.jobs) < 15:
            job = sequence.job(case, lengths[pick], group_size=int(rng.integers(1, 9)),
                               bits=float(rng.uniform(6.0, 14.0)))
            sequence.place(case, queue, job, fence=packets)
            case.doorbell(queue)
        case.cmd(f"WAIT 0 {int(rng.integers(50, 600))}")
    case.cmd("STREAM_IDLE 20000")
    for queue in queues:
        case.wait_records(queue)
    case.read(REG_APPEND_COUNT, packets)
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize(case, *sequences)
    gc.finish(case)


# ============================================================================
# Invalidate
# ============================================================================


def case_stale_fill(case, error=False):
    """Job A's fill of entry 5 is held while A is aborted, entry 5 moves from
    ppn 100 to ppn 200 and is invalidated. Job B must never read ppn 100."""
    gc.setup_faults(case, 8)
    first = case.add_queue(0)
    second = case.add_queue(1)
    case.program_queue(first)
    case.program_queue(second)
    old = Sequence(case, 64, 6, ppns=[11, 12, 13, 14, 15, 100])
    new = remapped(case, old, 5, 200)
    aborted = old.job(case, 6 * 64)
    old.place(case, first, aborted, status=bm.ST_ABORTED, partial=True)
    new.place(case, second, new.job(case, 6 * 64, bits=10))
    if error:
        case.cmd(f"ERR_RD {old.bt_base:x} 64 {gc.AXI_SLVERR}")
    case.cmd(f"HOLD_RD {old.bt_base:x} 64 3000")
    case.doorbell(first)
    case.cmd(f"WAIT_AR {old.bt_base:x} 64 20000")
    if error:
        case.cmd("ERR_CLEAR")
    case.cmd("WAIT 100")
    # the abort may wait for the held fill, so the host moves on without it
    case.write(qreg(0, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
    case.cmd(f"MEMW {old.bt_base + 20:x} {ba.entry_word(200, old.tenant):08x}")
    old_page, size = old.page(5)
    case.cmd(f"FORBID_RD {old_page:x} {size}")
    drained(case, [(old.bt_base, 64)])
    invalidate(case, old.bt_base + 20, 1)
    case.doorbell(second)
    wait_invalidate(case)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.read(gc.REG_IRQ_CAUSE, IRQ_INVALIDATE, IRQ_INVALIDATE)
    case.poll(qreg(0, gc.Q_STATUS), QS_ABORT_DONE | QS_BUSY, QS_ABORT_DONE, 5000)
    case.wait_records(second)
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize_remapped(case, old, new, 5)
    gc.finish(case)


def case_epoch_replay(case):
    """Two jobs and a packet miss on one table line while its fills are held
    and two invalidates wait, the second pending."""
    gc.setup_faults(case, 8)
    first = case.add_queue(0)
    second = case.add_queue(3)
    case.program_queue(first)
    case.program_queue(second)
    sequence = Sequence(case, 128, 1)
    sequence.place(case, first, sequence.job(case, 40, bits=10))
    sequence.place(case, second, sequence.job(case, 40, bits=8))
    header, beats = sequence.append(case, 50)
    case.cmd(f"HOLD_RD {sequence.bt_base:x} 64 0")
    case.doorbell(first)
    case.doorbell(second)
    stream(case, beats)
    case.cmd(f"WAIT_AR {sequence.bt_base:x} 64 20000")
    case.cmd("WAIT 200")
    page, size = sequence.page(0)
    drained(case, [(sequence.bt_base, 64), (page, size)])
    invalidate(case, sequence.bt_base, 1)
    invalidate(case, every=True)
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    case.cmd("WAIT 500")
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    case.cmd("RELEASE_RD")
    wait_invalidate(case)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.cmd("STREAM_IDLE 20000")
    case.wait_records(first)
    case.wait_records(second)
    case.read(REG_APPEND_COUNT, 1)
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize(case, sequence)
    gc.finish(case)


def case_fill_epoch_count(case):
    """A held fill of an aborted job keeps both invalidates from completing,
    and later jobs read only the new page."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(0)
    case.program_queue(queue)
    old = Sequence(case, 64, 2, ppns=[1, 40])
    new = remapped(case, old, 0, 2)
    aborted = old.job(case, 100)
    old.place(case, queue, aborted, status=bm.ST_ABORTED, partial=True)
    later = new.job(case, 100, bits=10)
    case.cmd(f"HOLD_RD {old.bt_base:x} 64 0")
    case.write(qreg(0, gc.Q_SQ_TAIL), 1)
    case.cmd(f"WAIT_AR {old.bt_base:x} 64 20000")
    case.write(qreg(0, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
    case.cmd(f"MEMW {old.bt_base:x} {ba.entry_word(2, old.tenant):08x}")
    invalidate(case, old.bt_base, 1)
    invalidate(case, old.bt_base, 2)
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    case.cmd("WAIT 2000")
    case.read(REG_INV_CMD, INV_BUSY, INV_BUSY)
    drained(case, [(old.bt_base, 64)])
    case.cmd("RELEASE_RD")
    wait_invalidate(case)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.poll(qreg(0, gc.Q_STATUS), QS_ABORT_DONE | QS_BUSY, QS_ABORT_DONE, 5000)
    page, size = old.page(0)
    case.cmd(f"FORBID_RD {page:x} {size}")
    case.write(qreg(0, gc.Q_CTRL), CTRL_ENABLE)
    new.place(case, queue, later)
    case.doorbell(queue)
    case.wait_records(queue)
    case.cmd("ALLOW")
    finalize_remapped(case, old, new, 0)
    gc.finish(case)


def case_xlate_pipe_sweeps(case):
    """Entry 2 moves between two pages of equal content while jobs run, the
    invalidate landing at a different point of each job."""
    gc.start(case)
    queue = case.add_queue(0, sq_size=16, cq_size=16)
    case.program_queue(queue)
    sequence = Sequence(case, 64, 5)
    pages = [sequence.ppns[2], unused_ppn(case, sequence)]
    case.write_page(sequence.kv_base, pages[1], 64, sequence.keys[128:192],
                    sequence.values[128:192])
    entry = sequence.bt_base + 8
    for n in range(8):
        case.cmd(f"CFG latency {int(case.rng.integers(20, 220))}")
        sequence.place(case, queue, sequence.job(case, 5 * 64 - 3, bits=9))
        case.doorbell(queue)
        case.cmd(f"WAIT {int(case.rng.integers(0, 400))} {int(case.rng.integers(400, 4000))}")
        old, new = pages[n % 2], pages[(n + 1) % 2]
        case.cmd(f"MEMW {entry:x} {ba.entry_word(new, sequence.tenant):08x}")
        invalidate(case, entry, 1)
        wait_invalidate(case)
        case.cmd(f"FORBID_RD {sequence.kv_base + old * 192 * 64:x} {192 * 64}")
        case.wait_records(queue)
        case.cmd("ALLOW")
    finalize(case, sequence)
    case.write_page(sequence.kv_base, pages[1], 64, sequence.keys[128:192],
                    sequence.values[128:192])
    gc.finish(case)


def case_xlate_pipe_steps(case):
    """Entry 2 is moved and every entry invalidated 0 to 6 cycles after the
    first read of its page, so the command meets that page's lookups at
    different stages."""
    gc.start(case, latency=30)
    queue = case.add_queue(0, sq_size=16, cq_size=16)
    case.program_queue(queue)
    sequence = Sequence(case, 64, 4)
    pages = [sequence.ppns[2], unused_ppn(case, sequence)]
    entry = sequence.bt_base + 8
    size = 192 * 64
    for step in range(7):
        old, new = pages[step % 2], pages[(step + 1) % 2]
        sequence.place(case, queue, sequence.job(case, 4 * 64, bits=9))
        case.doorbell(queue)
        case.cmd(f"WAIT_AR {sequence.kv_base + old * size:x} {size} 40000")
        if step:
            case.cmd(f"WAIT {step}")
        case.cmd(f"MEMW {entry:x} {ba.entry_word(new, sequence.tenant):08x}")
        case.write(REG_INV_CMD, INV_ALL)
        wait_invalidate(case)
        case.cmd(f"FORBID_RD {sequence.kv_base + old * size:x} {size}")
        case.wait_records(queue)
        case.cmd("ALLOW")
    finalize(case, sequence)
    case.write_page(sequence.kv_base, pages[1], 64, sequence.keys[128:192],
                    sequence.values[128:192])
    gc.finish(case)


def case_inv_other_queues(case):
    """The host rewrites one sequence's table and invalidates it while the
    jobs of two other queues run. Those jobs are compared with a calm run."""
    gc.start(case)
    gc.lookahead_off(case)
    queues = [case.add_queue(q) for q in (0, 1, 2)]
    for queue in queues:
        case.program_queue(queue)
    others = {}
    for queue in queues[:2]:
        sequence = Sequence(case, 128, 8)
        others[queue.index] = sequence
        jobs = [sequence.job(case, 8 * 64 - 11), sequence.job(case, 300)]
        for job in jobs:
            sequence.place(case, queue, job, compare_key_beats=True)
        sequence.jobs = jobs
    old = Sequence(case, 64, 4)
    moved = unused_ppn(case, old, *others.values())
    new = remapped(case, old, 3, moved)
    for queue in queues[:2]:
        case.doorbell(queue)
    # the rewritten sequence ran before, so its line is cached
    with disturbance(case):
        new.place(case, queues[2], old.job(case, 150, bits=9))
        case.doorbell(queues[2])
        case.wait_records(queues[2])
        case.cmd("WAIT 1500 4000")
        case.cmd(f"MEMW {old.bt_base + 12:x} {ba.entry_word(moved, old.tenant):08x}")
        drained(case, [(old.bt_base, 64)])
        invalidate(case, old.bt_base + 12, 1)
        wait_invalidate(case)
        case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
        page, size = old.page(3)
        case.cmd(f"FORBID_RD {page:x} {size}")
        new.place(case, queues[2], new.job(case, 4 * 64, bits=9))
        case.doorbell(queues[2])
        case.wait_records(queues[2])
    for queue in queues[:2]:
        case.wait_records(queue)
    for queue in queues[:2]:
        dump_queue(case, queue, others[queue.index].jobs)
    finalize(case, *others.values())
    finalize_remapped(case, old, new, 3)
    finish_compared(case)


def case_inv_append_outstanding(case):
    """An invalidate of every entry waits for the append writes counted
    before it."""
    gc.start(case)
    sequence = Sequence(case, 128, 2)
    page, size = sequence.page(1)
    header, beats = sequence.append(case, 64 + 30)
    case.cmd(f"HOLD_WR {page:x} {size} 0")
    stream(case, beats)
    case.cmd(f"WAIT_AW {page:x} {size} 20000")
    drained(case, [(page, size)])
    invalidate(case, every=True)
    case.cmd("WAIT 1500")
    case.read(REG_INV_CMD, INV_BUSY, INV_BUSY)
    case.cmd("RELEASE_WR")
    wait_invalidate(case)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.read(REG_APPEND_COUNT, 1)
    finalize(case, sequence)
    gc.finish(case)


def case_inv_back_to_back(case):
    """A pending invalidate keeps the range it was started with, and a third
    start is ignored."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(0)
    case.program_queue(queue)
    held = Sequence(case, 64, 2)
    table = Sequence(case, 64, 3)
    moved = remapped(case, table, 2, unused_ppn(case, table, held))
    table.place(case, queue, table.job(case, 3 * 64, bits=10))
    held.place(case, queue, held.job(case, 100, bits=10))
    moved.place(case, queue, moved.job(case, 3 * 64, bits=10))
    case.write(qreg(0, gc.Q_SQ_TAIL), 1)
    case.wait_records(queue, 1)
    case.cmd(f"HOLD_RD {held.bt_base:x} 64 0")
    case.write(qreg(0, gc.Q_SQ_TAIL), 2)
    case.cmd(f"WAIT_AR {held.bt_base:x} 64 20000")
    invalidate(case, held.bt_base, 2)
    case.cmd(f"MEMW {table.bt_base + 8:x} {moved.entries[2]:08x}")
    invalidate(case, table.bt_base + 8, 1)
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    # a new range and a third start must not reach the pending command
    case.write(REG_INV_BASE_LO, held.bt_base + 4)
    case.write(REG_INV_COUNT, 1)
    case.write(REG_INV_CMD, INV_RANGE)
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    case.read(REG_INV_BASE_LO, held.bt_base + 4)
    case.cmd("WAIT 500")
    case.cmd("RELEASE_RD")
    wait_invalidate(case)
    case.wait_records(queue, 2)
    page, size = table.page(2)
    case.cmd(f"FORBID_RD {page:x} {size}")
    case.doorbell(queue)
    case.wait_records(queue)
    case.cmd("ALLOW")
    finalize(case, held)
    finalize_remapped(case, table, moved, 2)
    gc.finish(case)


def case_inv_all_traffic(case):
    """Invalidates of every entry while a long job keeps the read port busy."""
    gc.start(case, latency=200)
    queue = case.add_queue(0)
    case.program_queue(queue)
    sequence = Sequence(case, 128, 48)
    job = sequence.job(case, 48 * 64)
    sequence.place(case, queue, job)
    case.doorbell(queue)
    for n in range(3):
        case.cmd("WAIT 2000 6000")
        drained(case, [(sequence.kv_base, POOL * 192 * 128), (sequence.bt_base, 256)])
        invalidate(case, every=True)
        wait_invalidate(case, 1000 + 1300 + 200)
        case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.wait_records(queue)
    finalize(case, sequence)
    gc.finish(case)


def case_inv_after_reset(case):
    """An invalidate written in the first cycle after reset."""
    gc.start(case)
    queue = case.add_queue(0)
    sequence = Sequence(case, 64, 2)
    sequence.place(case, queue, sequence.job(case, 120, bits=10))
    case.cmd("RESET 1")
    case.write(REG_INV_CMD, INV_ALL)
    wait_invalidate(case, 3000)
    case.read(gc.REG_IRQ_CAUSE, IRQ_INVALIDATE, IRQ_INVALIDATE)
    case.write(gc.REG_IRQ_ENABLE, 0x3FFFF)
    case.program_queue(queue)
    case.doorbell(queue)
    case.wait_records(queue)
    finalize(case, sequence)
    gc.finish(case)

def case_inv_range_lines(case):
    """A range of four entries across two table lines: the entry at its far
    end is dropped, and the next job reads only its new page."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(1)
    case.program_queue(queue)
    table = Sequence(case, 64, 20)
    moved = remapped(case, table, 17, unused_ppn(case, table))
    table.place(case, queue, table.job(case, 20 * 64 - 7, bits=10))
    moved.place(case, queue, moved.job(case, 20 * 64 - 7, bits=10))
    case.write(qreg(1, gc.Q_SQ_TAIL), 1)
    case.wait_records(queue, 1)
    case.cmd(f"MEMW {table.bt_base + 4 * 17:x} {moved.entries[17]:08x}")
    drained(case, [])
    invalidate(case, table.bt_base + 4 * 14, 4)
    wait_invalidate(case)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    page, size = table.page(17)
    case.cmd(f"FORBID_RD {page:x} {size}")
    case.doorbell(queue)
    case.wait_records(queue)
    case.cmd("ALLOW")
    finalize_remapped(case, table, moved, 17)
    gc.finish(case)


def case_inv_then_append(case):
    """After a cached entry is moved and invalidated, a packet through it
    writes the new page and leaves the old one alone."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(0)
    case.program_queue(queue)
    table = Sequence(case, 128, 3)
    moved = remapped(case, table, 2, unused_ppn(case, table))
    table.place(case, queue, table.job(case, 3 * 64, bits=10))
    case.write(qreg(0, gc.Q_SQ_TAIL), 1)
    case.wait_records(queue, 1)
    case.cmd(f"MEMW {table.bt_base + 8:x} {moved.entries[2]:08x}")
    invalidate(case, table.bt_base + 8, 1)
    wait_invalidate(case)
    old_page, size = table.page(2)
    case.cmd(f"FORBID_WR {old_page:x} {size}")
    case.cmd(f"FORBID_RD {old_page:x} {size}")
    stream(case, moved.append(case, 2 * 64 + 50)[1])
    case.cmd("STREAM_IDLE 20000")
    moved.place(case, queue, moved.job(case, 2 * 64 + 51, bits=10), fence=1)
    case.doorbell(queue)
    case.wait_records(queue)
    case.cmd("ALLOW")
    case.read(REG_APPEND_COUNT, 1)
    finalize_remapped(case, table, moved, 2)
    gc.finish(case)


def case_inv_range_random(case):
    """Random entries of a 20-entry table move between two pages of equal
    content, each followed by an invalidate of a random range around it."""
    gc.start(case, latency=40)
    rng = case.rng
    queue = case.add_queue(0, sq_size=16, cq_size=16)
    case.program_queue(queue)
    sequence = Sequence(case, 64, 20)
    twins = {}
    current = list(sequence.ppns)
    sequence.place(case, queue, sequence.job(case, 20 * 64, bits=9))
    case.doorbell(queue)
    case.wait_records(queue)
    for step in range(6):
        lp = int(rng.integers(0, 20))
        if lp not in twins:
            twins[lp] = unused_ppn(case, sequence)
            sequence.ppns.append(twins[lp])
        old = current[lp]
        new = twins[lp] if old == sequence.ppns[lp] else sequence.ppns[lp]
        current[lp] = new
        first = max(0, lp - int(rng.integers(0, 18)))
        count = lp - first + 1 + int(rng.integers(0, 18))
        case.cmd(f"MEMW {sequence.bt_base + 4 * lp:x} {ba.entry_word(new, sequence.tenant):08x}")
        invalidate(case, sequence.bt_base + 4 * first, count)
        wait_invalidate(case)
        case.cmd(f"FORBID_RD {sequence.kv_base + old * 192 * 64:x} {192 * 64}")
        sequence.place(case, queue, sequence.job(case, 20 * 64, bits=9))
        case.doorbell(queue)
        case.wait_records(queue)
        case.cmd("ALLOW")
    # the twins are written after the pages they copy
    for lp, twin in twins.items():
        sequence.ppns.remove(twin)
    finalize(case, sequence)
    keys, values = sequence.initial
    for lp, twin in twins.items():
        case.write_page(sequence.kv_base, twin, 64, keys[64 * lp:64 * lp + 64],
                        values[64 * lp:64 * lp + 64])
    gc.finish(case)


def case_inv_cmd_fields(case):
    """Both start bits start one invalidate, a start while one is pending is
    ignored, an unstrobed start byte starts nothing, and completion raises
    the interrupt."""
    gc.setup_faults(case, 8)
    queue = case.add_queue(0)
    case.program_queue(queue)
    sequence = Sequence(case, 64, 2)
    sequence.place(case, queue, sequence.job(case, 100, bits=10))
    case.cmd(f"WS {REG_INV_CMD:03x} 00000003 e 0")
    case.read(REG_INV_CMD, 0)
    case.write(gc.REG_IRQ_ENABLE, IRQ_INVALIDATE)
    case.cmd(f"HOLD_RD {sequence.bt_base:x} 64 0")
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {sequence.bt_base:x} 64 20000")
    case.write(REG_INV_CMD, INV_RANGE | INV_ALL)
    case.read(REG_INV_CMD, INV_BUSY)
    case.write(REG_INV_CMD, INV_RANGE)
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    case.write(REG_INV_CMD, INV_ALL)
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    case.cmd("IRQ 0")
    case.cmd("WAIT 300")
    case.cmd("RELEASE_RD")
    wait_invalidate(case)
    case.cmd("IRQ 1")
    case.read(gc.REG_IRQ_CAUSE, IRQ_INVALIDATE, IRQ_INVALIDATE)
    case.write(gc.REG_IRQ_CAUSE, IRQ_INVALIDATE)
    case.cmd("IRQ 0")
    case.wait_records(queue)
    finalize(case, sequence)
    gc.finish(case)


FILL_WAIT     = 50
STALE_RETURN  = 30
SLOW_REFILL   = 1500


def held_first_fill(case, sequence, queue):
    """The job's first table fill is held until about STALE_RETURN cycles
    after the command that follows FILL_WAIT, and every later fill of the
    line is answered SLOW_REFILL cycles after its address."""
    table = sequence.bt_base
    case.cmd(f"RD_WINDOW {table:x} 64")
    # the command is accepted about four cycles after the wait ends
    case.cmd(f"HOLD_RD {table:x} 64 {FILL_WAIT + 4 + STALE_RETURN}")
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {table:x} 64 20000")
    case.cmd("UNHOLD_RD")
    case.cmd(f"HOLD_RD {table:x} 64 {SLOW_REFILL}")
    case.cmd(f"WAIT {FILL_WAIT}")


def stale_return(case):
    """The held fill returns after the command. Refills are of the new epoch,
    so the drain counts from this return alone."""
    case.cmd("RD_CHECK 0")
    case.cmd("WAIT_RD 1 200")
    drained(case, [])


def case_inv_slow_refill(case):
    """A 192-token decode job's first table fill is held while every entry is
    invalidated. The fill returns 30 cycles after the command, and the
    replayed lookup's refill takes 1,500 cycles. The invalidate must complete
    within the drain target of the held fill's return."""
    gc.start(case, latency=4)
    case.fault_ring(8)
    case.cmd("LATENCY_RANGE 1 4")
    queue = case.add_queue(0)
    case.program_queue(queue)
    sequence = Sequence(case, 64, 3)
    sequence.place(case, queue, sequence.job(case, 3 * 64, bits=10))
    held_first_fill(case, sequence, queue)
    invalidate(case, every=True)
    stale_return(case)
    wait_invalidate(case, 3000)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.read(gc.REG_IRQ_CAUSE, IRQ_INVALIDATE, IRQ_INVALIDATE)
    case.cmd(f"SHOW {gc.REG_PERF_BASE + 4 * 8:03x} DRAIN_CYCLES")
    case.wait_records(queue)
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize(case, sequence)
    gc.finish(case)


def case_inv_held_start(case):
    """Invalidate A of the job's entries runs with B pending when the held
    fill returns. A completes while B waits for the slow refill of A's
    replayed lookup, and a start C of one moved entry is then taken. No read
    reaches the moved page's old copy once C has completed."""
    gc.start(case, latency=4)
    case.fault_ring(8)
    case.write(gc.REG_IRQ_ENABLE, IRQ_INVALIDATE)
    case.cmd("LATENCY_RANGE 1 4")
    queue = case.add_queue(0)
    case.program_queue(queue)
    sequence = Sequence(case, 64, 6)
    sequence.place(case, queue, sequence.job(case, 6 * 64, bits=10))
    moved = 4
    ppn = unused_ppn(case, sequence)
    entry = sequence.bt_base + 4 * moved
    page, size = sequence.page(moved)

    case.write(REG_INV_BASE_LO, sequence.bt_base)
    case.write(REG_INV_BASE_HI, sequence.bt_base >> 32)
    case.write(REG_INV_COUNT, 6)
    held_first_fill(case, sequence, queue)
    case.write(REG_INV_CMD, INV_RANGE)
    invalidate(case, every=True)
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    stale_return(case)
    case.poll(gc.REG_IRQ_CAUSE, IRQ_INVALIDATE, IRQ_INVALIDATE, 3000)
    case.cmd(f"RDRAIN invalidate {DRAIN_LIMIT}")
    case.write(gc.REG_IRQ_CAUSE, IRQ_INVALIDATE)

    # B is held, so one command is outstanding and one more start is taken
    case.read(REG_INV_CMD, INV_BUSY)
    case.cmd(f"MEMW {entry:x} {ba.entry_word(ppn, sequence.tenant):08x}")
    case.cmd(f"STALE {page:x} {size}")
    invalidate(case, entry, 1)
    case.read(REG_INV_CMD, INV_BUSY | INV_PENDING)
    # the refill of A's replayed lookup is still out, so B has not started
    case.cmd("RD_CHECK 1")
    case.cmd("INV_WAIT 20000")
    case.cmd("STALE_REPORT")
    case.cmd(f"FORBID_RD {page:x} {size}")
    case.cmd(f"WAIT_AR {sequence.kv_base + ppn * size:x} {size} 20000")
    case.wait_records(queue)
    case.cmd("ALLOW")
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize(case, sequence)
    keys, values = sequence.initial
    case.write_page(sequence.kv_base, ppn, 64, keys[64 * moved:64 * moved + 64],
                    values[64 * moved:64 * moved + 64])
    gc.finish(case)


# ============================================================================
# Quiesce and abort
# ============================================================================


def final_plane_holds(case, sequence, pages):
    regions = []
    for lp in range(pages):
        base = sequence.kv_base + sequence.ppns[lp] * 192 * sequence.head_dim
        plane = base + 11 * 8 * sequence.head_dim
        regions.append(plane)
        case.cmd(f"HOLD_RD {plane:x} {8 * sequence.head_dim} 300")
    return regions


def case_quiesce_final_plane(case):
    """A quiesce, then an abort with SLVERR in the last round, while the
    job's final key plane is in flight."""
    gc.start(case)
    gc.lookahead_off(case)
    queue = case.add_queue(4, sq_size=8, cq_size=8)
    case.program_queue(queue)
    q = 4
    sequence = Sequence(case, 128, 5)

    # quiesce, then the job runs again to its result
    job = sequence.job(case, 5 * 64 - 20)
    sequence.place(case, queue, job, restart=True, compare_key_beats=True)
    planes = final_plane_holds(case, sequence, 5)
    case.doorbell(queue)
    case.cmd(f"WAIT_AR {planes[0]:x} {8 * 128} 100000")
    drained(case, job_regions(job))
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
    case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 5000)
    case.cmd(f"RDRAIN quiesce {DRAIN_LIMIT}")
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 5000)
    case.read(qreg(q, gc.Q_SQ_HEAD), 0)
    case.read(qreg(q, gc.Q_CQ_TAIL), 0)
    case.write(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE)
    case.cmd("RELEASE_RD")
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.wait_records(queue)

    # abort, with an error on a final-plane read that returns in the drain
    job = sequence.job(case, 5 * 64 - 20)
    sequence.place(case, queue, job, status=bm.ST_ABORTED, partial=True)
    sequence.place(case, queue, sequence.job(case, 200, bits=10))
    planes = final_plane_holds(case, sequence, 5)
    case.cmd(f"ERR_RD {planes[0]:x} 64 {gc.AXI_SLVERR}")
    case.write(qreg(q, gc.Q_SQ_TAIL), 2)
    case.cmd(f"WAIT_AR {planes[0]:x} {8 * 128} 100000")
    drained(case, job_regions(job))
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
    case.poll(qreg(q, gc.Q_STATUS), QS_ABORT_DONE, QS_ABORT_DONE, 5000)
    case.cmd(f"RDRAIN abort {DRAIN_LIMIT}")
    case.cmd("ERR_CLEAR")
    case.cmd("RELEASE_RD")
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 5000)
    case.read(qreg(q, gc.Q_CQ_TAIL), 2)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.doorbell(queue)
    case.wait_records(queue)
    finalize(case, sequence)
    gc.finish(case)


def case_quiesce_writeback(case):
    """A quiesce while the job writes its rows with the write port stalled:
    done at once, busy until the record lands, no late write afterwards."""
    gc.start(case)
    case.cmd("CFG wlatency 600")
    queue = case.add_queue(2, sq_size=4, cq_size=4)
    case.program_queue(queue)
    q = 2
    sequence = Sequence(case, 64, 3)
    job = sequence.job(case, 170, bits=10)
    sequence.place(case, queue, job)
    out = job.desc["out_base"]
    case.cmd(f"HOLD_WR {out:x} {8 * 2 * 64} 0")
    case.doorbell(queue)
    case.cmd(f"WAIT_AW {out:x} {8 * 2 * 64} 100000")
    drained(case, job_regions(job))
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
    case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 1500)
    case.cmd(f"RDRAIN quiesce {DRAIN_LIMIT}")
    case.read(qreg(q, gc.Q_STATUS), QS_BUSY, QS_BUSY)
    case.cmd("WAIT 2000")
    case.read(qreg(q, gc.Q_STATUS), QS_BUSY, QS_BUSY)
    case.read(qreg(q, gc.Q_CQ_TAIL), 0)
    case.cmd("RELEASE_WR")
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 20000)
    case.read(qreg(q, gc.Q_CQ_TAIL), 1)
    case.read(qreg(q, gc.Q_SQ_HEAD), 1)
    case.cmd(f"FORBID_WR {out:x} {8 * 2 * 64}")
    case.cmd(f"FORBID_WR {queue.cq_base:x} 32")
    case.cmd("WAIT 3000")
    case.cmd("ALLOW")
    # the same rings take one more job
    case.write(qreg(q, gc.Q_CTRL), 0)
    case.write(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE)
    case.write(qreg(q, gc.Q_CQ_HEAD), 1)
    sequence.place(case, queue, sequence.job(case, 150, bits=10))
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.doorbell(queue)
    case.wait_records(queue)
    finalize(case, sequence)
    gc.finish(case)


def case_quiesce_many_reads(case):
    """Abort and quiesce with many reads in flight to a 200-cycle memory,
    every read that returns in the drain answered with SLVERR."""
    gc.start(case, latency=200)
    queue = case.add_queue(6, sq_size=8, cq_size=8)
    case.program_queue(queue)
    q = 6
    sequence = Sequence(case, 128, 40)
    region = (sequence.kv_base, POOL * 192 * 128)

    job = sequence.job(case, 40 * 64)
    sequence.place(case, queue, job, status=bm.ST_ABORTED, partial=True)
    case.doorbell(queue)
    case.cmd("WAIT 4000 9000")
    drained(case, job_regions(job))
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
    case.cmd(f"ERR_RD {region[0]:x} {region[1]} {gc.AXI_SLVERR}")
    case.poll(qreg(q, gc.Q_STATUS), QS_ABORT_DONE, QS_ABORT_DONE, 5000)
    case.cmd(f"RDRAIN abort {DRAIN_LIMIT}")
    case.cmd("ERR_CLEAR")
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 5000)
    case.read(qreg(q, gc.Q_CQ_TAIL), 1)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.write(qreg(q, gc.Q_STATUS), QS_ABORT_DONE)

    job = sequence.job(case, 40 * 64, bits=10)
    sequence.place(case, queue, job, restart=True)
    case.doorbell(queue)
    case.cmd("WAIT 4000 9000")
    drained(case, job_regions(job))
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
    case.cmd(f"ERR_RD {region[0]:x} {region[1]} {gc.AXI_SLVERR}")
    case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 5000)
    case.cmd(f"RDRAIN quiesce {DRAIN_LIMIT}")
    case.cmd("ERR_CLEAR")
    case.poll(qreg(q, gc.Q_STATUS), QS_BUSY, 0, 5000)
    case.read(qreg(q, gc.Q_SQ_HEAD), 1)
    case.read(qreg(q, gc.Q_CQ_TAIL), 1)
    case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.wait_records(queue)
    finalize(case, sequence)
    gc.finish(case)


def case_stop_before_dispatch(case):
    """Abort and quiesce of a job whose descriptor read is held, and abort of
    a job that waits for the cluster behind another queue's job."""
    gc.start(case)
    first = case.add_queue(2, sq_size=8, cq_size=8)
    second = case.add_queue(3, sq_size=8, cq_size=8)
    case.program_queue(first)
    case.program_queue(second)
    sequence = Sequence(case, 64, 4)

    # abort while the descriptor read is held
    aborted = sequence.job(case, 200)
    sequence.place(case, first, aborted, status=bm.ST_ABORTED, partial=True)
    set_record_cluster(case, first, 0xFF)
    slot = first.sq_base
    case.cmd(f"HOLD_RD {slot:x} 128 600")
    case.write(qreg(2, gc.Q_SQ_TAIL), 1)
    case.cmd(f"WAIT_AR {slot:x} 128 20000")
    drained(case, [(slot, 128)])
    case.write(qreg(2, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
    case.poll(qreg(2, gc.Q_STATUS), QS_ABORT_DONE | QS_BUSY, QS_ABORT_DONE, 5000)
    case.cmd(f"RDRAIN abort {DRAIN_LIMIT}")
    case.read(qreg(2, gc.Q_CQ_TAIL), 1)
    case.read(qreg(2, gc.Q_SQ_HEAD), 1)
    case.cmd("RELEASE_RD")
    case.write(qreg(2, gc.Q_STATUS), QS_ABORT_DONE)
    case.write(qreg(2, gc.Q_CTRL), CTRL_ENABLE)

    # quiesce while the descriptor read is held, then the job runs
    resumed = sequence.job(case, 230, bits=10)
    sequence.place(case, first, resumed, restart=True)
    slot = first.sq_base + 128
    case.cmd(f"HOLD_RD {slot:x} 128 600")
    case.write(qreg(2, gc.Q_SQ_TAIL), 2)
    case.cmd(f"WAIT_AR {slot:x} 128 20000")
    drained(case, [(slot, 128)])
    case.write(qreg(2, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
    case.poll(qreg(2, gc.Q_STATUS), QS_QUIESCE_DONE | QS_BUSY, QS_QUIESCE_DONE, 5000)
    case.cmd(f"RDRAIN quiesce {DRAIN_LIMIT}")
    case.read(qreg(2, gc.Q_SQ_HEAD), 1)
    case.read(qreg(2, gc.Q_CQ_TAIL), 1)
    case.cmd("RELEASE_RD")
    case.write(qreg(2, gc.Q_STATUS), QS_QUIESCE_DONE)
    case.write(qreg(2, gc.Q_CTRL), CTRL_ENABLE)
    case.wait_records(first)

    # abort of a job that waits for the cluster
    long_job = sequence.job(case, 4 * 64, bits=12)
    sequence.place(case, first, long_job)
    waiting = sequence.job(case, 100)
    sequence.place(case, second, waiting, status=bm.ST_ABORTED, partial=True)
    set_record_cluster(case, second, 0xFF)
    case.cmd("CFG latency 300")
    case.doorbell(first)
    case.cmd(f"WAIT_AR {sequence.kv_base:x} {POOL * 192 * 64} 20000")
    case.doorbell(second)
    case.poll(qreg(3, gc.Q_STATUS), QS_BUSY, QS_BUSY, 5000)
    case.cmd("WAIT 200")
    drained(case, [])
    case.write(qreg(3, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
    case.poll(qreg(3, gc.Q_STATUS), QS_ABORT_DONE | QS_BUSY, QS_ABORT_DONE, 5000)
    case.cmd(f"RDRAIN abort {DRAIN_LIMIT}")
    case.read(qreg(2, gc.Q_CQ_TAIL), 2)
    case.wait_records(first)
    case.wait_records(second)
    finalize(case, sequence)
    gc.finish(case)


def case_quiesce_parked(case):
    """Quiesce and abort of a job parked on its fence while another queue
    runs. The other queue is compared with a calm run."""
    gc.start(case)
    gc.lookahead_off(case)
    parked_queue = case.add_queue(5)
    busy_queue = case.add_queue(6)
    case.program_queue(parked_queue)
    case.program_queue(busy_queue)
    sequence = Sequence(case, 64, 2)
    other = Sequence(case, 128, 6)
    jobs = [other.job(case, 6 * 64 - 1), other.job(case, 200), other.job(case, 333)]
    for job in jobs:
        other.place(case, busy_queue, job, compare_key_beats=True)
    case.doorbell(busy_queue)
    with disturbance(case):
        parked = sequence.job(case, 100)
        sequence.place(case, parked_queue, parked, fence=1, status=bm.ST_ABORTED, partial=True)
        set_record_cluster(case, parked_queue, 0xFF)
        case.doorbell(parked_queue)
        case.poll(qreg(5, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
        drained(case, [])
        case.write(qreg(5, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
        case.poll(qreg(5, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 2000)
        case.cmd(f"RDRAIN quiesce {DRAIN_LIMIT}")
        case.poll(qreg(5, gc.Q_STATUS), QS_BUSY | QS_FENCE_WAIT, 0, 2000)
        case.read(qreg(5, gc.Q_SQ_HEAD), 0)
        case.write(qreg(5, gc.Q_STATUS), QS_QUIESCE_DONE)
        case.write(qreg(5, gc.Q_CTRL), CTRL_ENABLE)
        case.poll(qreg(5, gc.Q_STATUS), QS_FENCE_WAIT, QS_FENCE_WAIT, 20000)
        drained(case, [])
        case.write(qreg(5, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
        case.poll(qreg(5, gc.Q_STATUS), QS_ABORT_DONE, QS_ABORT_DONE, 2000)
        case.cmd(f"RDRAIN abort {DRAIN_LIMIT}")
        case.poll(qreg(5, gc.Q_STATUS), QS_BUSY, 0, 2000)
        case.read(qreg(5, gc.Q_CQ_TAIL), 1)
        case.read(qreg(5, gc.Q_SQ_HEAD), 1)
    case.wait_records(busy_queue)
    dump_queue(case, busy_queue, jobs)
    finalize(case, sequence, other)
    finish_compared(case)


def case_abort_other_queues(case):
    """A long job of queue 0 is aborted while queue 1 runs. Queue 1 is
    compared with a calm run."""
    gc.start(case, latency=120)
    gc.lookahead_off(case)
    victim_queue = case.add_queue(0)
    busy_queue = case.add_queue(1)
    case.program_queue(victim_queue)
    case.program_queue(busy_queue)
    victim = Sequence(case, 128, 30)
    other = Sequence(case, 64, 8)
    jobs = [other.job(case, 8 * 64 - 5), other.job(case, 100), other.job(case, 400)]
    with disturbance(case):
        job = victim.job(case, 30 * 64)
        victim.place(case, victim_queue, job, status=bm.ST_ABORTED, partial=True)
        case.doorbell(victim_queue)
        case.cmd("WAIT 1000 3000")
    for job_other in jobs:
        other.place(case, busy_queue, job_other, compare_key_beats=True)
    case.doorbell(busy_queue)
    with disturbance(case):
        case.cmd("WAIT 500 3000")
        drained(case, job_regions(job))
        case.write(qreg(0, gc.Q_CTRL), CTRL_ENABLE | CTRL_ABORT)
        case.poll(qreg(0, gc.Q_STATUS), QS_ABORT_DONE, QS_ABORT_DONE, 5000)
        case.cmd(f"RDRAIN abort {DRAIN_LIMIT}")
        case.poll(qreg(0, gc.Q_STATUS), QS_BUSY, 0, 5000)
    case.wait_records(busy_queue)
    dump_queue(case, busy_queue, jobs)
    finalize(case, victim, other)
    finish_compared(case)

def case_reconfig_random(case):
    """Growing sequences read by fenced decode jobs on two queues, with
    invalidates of every entry and quiesces of either queue at random
    points. Every job ends with the model's result."""
    gc.setup_faults(case, 8)
    rng = case.rng
    queues = [case.add_queue(q, sq_size=16, cq_size=16) for q in (2, 5)]
    for queue in queues:
        case.program_queue(queue)
    sequences = [Sequence(case, 128, 3), Sequence(case, 64, 2)]
    lengths = [int(rng.integers(40, 120)), int(rng.integers(20, 100))]
    packets = 0
    for step in range(16):
        pick = int(rng.integers(0, 2))
        sequence, queue = sequences[pick], queues[pick]
        stream(case, sequence.append(case, lengths[pick])[1])
        lengths[pick] += 1
        packets += 1
        if rng.random() < 0.7 and len(queue.jobs) < 15:
            job = sequence.job(case, lengths[pick], group_size=int(rng.integers(1, 9)),
                               bits=float(rng.uniform(6.0, 14.0)))
            sequence.place(case, queue, job, fence=packets, restart=True)
            case.doorbell(queue)
        case.cmd(f"WAIT 0 {int(rng.integers(100, 900))}")
        event = rng.random()
        if event < 0.3:
            case.write(REG_INV_CMD, INV_ALL)
            wait_invalidate(case)
        elif event < 0.6:
            q = queues[int(rng.integers(0, 2))].index
            case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE | CTRL_QUIESCE)
            case.poll(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE, QS_QUIESCE_DONE, 20000)
            case.write(qreg(q, gc.Q_STATUS), QS_QUIESCE_DONE)
            case.write(qreg(q, gc.Q_CTRL), CTRL_ENABLE)
    case.cmd("STREAM_IDLE 20000")
    for queue in queues:
        case.wait_records(queue)
    case.read(REG_APPEND_COUNT, packets)
    case.read(gc.REG_FAULT_TAIL, 0)
    finalize(case, *sequences)
    gc.finish(case)


# ============================================================================
# Registration
# ============================================================================


for _name, _function, _title in (
    ("top_append_fence", case_append_fence, "fenced jobs read appended tokens"),
    ("top_append_race", case_append_race, "append of token 4 racing a fenced decode job"),
    ("top_fork_append", case_fork_append, "append through one of two tables of a page"),
    ("top_dropped_packet", case_dropped_packet, "packets dropped on a faulting entry"),
    ("top_fence_park", case_fence_park, "parked job waits for a later packet"),
    ("top_append_malformed", case_append_malformed, "short, long and ill-formed packets"),
    ("top_append_write_error", case_append_write_error, "SLVERR on an append write"),
    ("top_append_full_table", case_append_full_table, "in-flight table full, stream held"),
    ("top_append_reset", case_append_reset, "reset mid-packet, beat right after reset"),
    ("top_append_order", case_append_order, "packets for one sector in header order"),
    ("top_append_decode", case_append_decode, "sequences grow while fenced jobs read them"),
    ("top_append_xlate_faults", case_append_xlate_faults, "append translation faults"),
    ("top_append_held_run", case_append_held_run, "abort and quiesce of a held run"),
    ("top_stale_fill", case_stale_fill, "stale fill after remap and invalidate"),
    ("top_stale_fill_error", lambda c: case_stale_fill(c, error=True),
     "stale fill returning SLVERR"),
    ("top_epoch_replay", case_epoch_replay, "held fills under two invalidates"),
    ("top_fill_epoch_count", case_fill_epoch_count, "held fill keeps invalidates busy"),
    ("top_xlate_pipe_sweeps", case_xlate_pipe_sweeps, "remap and invalidate at swept points"),
    ("top_xlate_pipe_steps", case_xlate_pipe_steps, "invalidate 0 to 6 cycles after a read"),
    ("top_inv_other_queues", case_inv_other_queues, "invalidate while other queues run"),
    ("top_inv_append_outstanding", case_inv_append_outstanding,
     "invalidate with append writes outstanding"),
    ("top_inv_back_to_back", case_inv_back_to_back, "pending invalidate keeps its range"),
    ("top_inv_all_traffic", case_inv_all_traffic, "invalidate all under read traffic"),
    ("top_inv_after_reset", case_inv_after_reset, "invalidate in the first cycle after reset"),
    ("top_inv_range_lines", case_inv_range_lines, "invalidate range across two lines"),
    ("top_inv_range_random", case_inv_range_random, "random ranges around moved entries"),
    ("top_inv_cmd_fields", case_inv_cmd_fields, "INV_CMD start bits, strobes and interrupt"),
    ("top_inv_then_append", case_inv_then_append, "append through a moved entry"),
    ("top_inv_slow_refill", case_inv_slow_refill,
     "invalidate completes while its replayed lookup's refill is slow"),
    ("top_inv_held_start", case_inv_held_start,
     "start taken while the next invalidate is held"),
    ("top_quiesce_final_plane", case_quiesce_final_plane,
     "quiesce and abort during the final plane"),
    ("top_quiesce_writeback", case_quiesce_writeback, "quiesce during a stalled writeback"),
    ("top_quiesce_many_reads", case_quiesce_many_reads,
     "abort and quiesce with reads in flight and errors"),
    ("top_stop_before_dispatch", case_stop_before_dispatch,
     "abort and quiesce before a job reaches the cluster"),
    ("top_quiesce_parked", case_quiesce_parked, "quiesce and abort of a parked job"),
    ("top_abort_other_queues", case_abort_other_queues, "abort while another queue runs"),
    ("top_reconfig_random", case_reconfig_random,
     "appends, invalidates and quiesces at random points"),
):
    gc.register(_name, _function, _title)
