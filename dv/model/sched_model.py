#!/usr/bin/env python3
# ============================================================================
# sched_model.py : closed-loop cycle model of the key-phase schedule
# ============================================================================
"""Cycle model of one small-build read port during a bandwidth job.

Pruning is bit-exact: every key beat is judged with the threshold as it stands
when the beat is scored, so death planes follow the issue order. The memory,
read IDs, reorder buffer, translation cache, lanes and V unit are modelled at
the level that decides when a beat can be on the bus."""

import argparse
import multiprocessing
import os
import sys
from collections import deque
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bsk_model as bm  # noqa: E402
import gen_cases  # noqa: E402

PLANES = 12
UNLIKELY = -1
LIKELY = 1
SURE = 2
TILE_SECTORS = 64
PAGE_SECTORS = 16
TPS = 4
VALUE_OFFSET = 12288     # 96 x H bytes into the page at H = 128
QUERY_BEATS = 32        # 8 rows of 128 16-bit elements
DESCRIPTOR_BEATS = 2
IDLE_CAUSES = ("ar", "ids", "rob", "xlate", "norun", "other")


# ============================================================================
# Configuration
# ============================================================================

@dataclass
class Config:
    read_ids: int = 64
    rob_beats: int = 256
    latency: int = 200
    slots: int = 256
    open_tiles: int = 16
    lookahead: bool = True
    burst_cap: int = 16
    pool: int = 16
    run_table: int = 64
    issue_latency: int = 14       # run selected to AR handshake
    pipe_depth: int = 10          # requests between the run engine and AR issue
    score_latency: int = 12       # R beat to the run engine's result
    release_latency: int = 4      # R beat to the reorder buffer release
    xlate_lines: int = 4
    fill_latency: int = 220
    stage_sectors: int = 20
    softmax_latency: int = 40
    retire_cycles_per_sector: int = 1
    # Rules weighed with the model
    late_all_tiles: bool = False  # late-plane runs of every open tile by age
    long_cap: int = 0             # reorder beats that long key and value runs may hold
    long_run: int = 3             # a run of more beats than this is long
    early_open: bool = False      # open the next tile while the last one generates
    tail_ahead: int = 1           # planes requested ahead once no tile is left to open
    tail_tiles: int = 0           # the tail starts this many tiles before the last one opens
    tail_renew: bool = False      # in the tail, a lookahead run whose parent is scored may have one
    ahead_by_age: bool = False    # lookahead for the oldest tile first
    ahead_always: bool = False    # the tail lookahead depth for the whole job
    oldest_ahead: int = 0         # lookahead of the oldest tile from this plane on, before younger runs
    depth_by_plane: tuple = None  # planes a request may run ahead of its sector's last scored plane
    key_ids: int = 0              # AXI IDs that key reads take in turn, 0 for one each
    value_ids: int = 0            # the same for value reads
    id_at_last: bool = False      # a read's ID is free at its last beat, before release
    dense_ahead: int = 0          # lookahead up to this plane goes before ready runs
    sure_ahead: int = 0           # lookahead depth of runs whose sectors are all sure
    likely: float = 0.0           # share of the bound range that marks a sector likely
    likely_ahead: int = 0         # lookahead depth of runs whose sectors are all likely
    floor: float = 0.0            # the last tile runs ahead only for sectors above this share
    sure_first: int = 0           # sure lookahead goes before ready runs below this many IDs
    sure_quota: int = 0           # or while fewer sure lookahead reads are in flight
    sure_split: bool = False      # sure and other sectors go in runs of their own
    last_depth: int = 0           # lookahead depth of the last tile's runs
    youngest_first: bool = False  # youngest tile first once every page is open
    value_cap: int = 0            # reorder beats that value reads may hold from request
    discard_budget: float = 0.0   # lookahead past plane 2 that is not sure stops at this share
    sure_budget: bool = False     # the budget stops sure lookahead too, and dense lookahead at twice it
    value_fill: bool = False      # value reads only while no key run is ready
    # Reorder release and weight buffer
    stream_release: bool = True   # keys and values leave the reorder buffer in orders of their own
    weight_tiles: int = 2         # retired tiles whose weights the V unit holds
    seed: int = 1


@dataclass
class Run:
    index: int
    tile: int
    page: int
    first: int
    count: int
    plane: int
    lookahead: bool = False
    depth: int = 0
    parent: "Run" = None
    child: "Run" = None
    issued: bool = False
    pending: int = 0
    live: set = field(default_factory=set)
    fin: set = field(default_factory=set)
    grades: dict = field(default_factory=dict)
    grade: int = 0
    order: int = 0
    speculative: bool = False


@dataclass
class Burst:
    kind: str
    beats: int
    run: Run = None
    sectors: list = None
    issued: int = 0
    due: int = 0
    returned: int = 0
    released: int = 0
    arrivals: list = field(default_factory=list)
    axi: int = -1


# ============================================================================
# Job data
# ============================================================================

def perf_job(profile, draw=None):
    """The bandwidth job of a profile, or of one of its draws in make perf."""
    name = f"top_perf_{profile}"
    if draw is not None:
        name = f"draw{draw}/{name}"
    case = gen_cases.Case(name, gen_cases.case_seed(name), "")
    return gen_cases.perf_profile(case, profile)


class Pruning:
    """Bit-exact bounds per plane and the live pairs of every sector."""

    def __init__(self, job):
        ctx = job.context_length
        self.job = job
        self.offset = job.offset
        _, self.upper, self.lower = bm.plane_scores(job.q[:job.group_size], job.keys[:ctx])
        self.scores = bm.exact_scores(job.q[:job.group_size], job.keys[:ctx])
        self.sectors = (ctx + TPS - 1) // TPS
        self.tiles = (self.sectors + TILE_SECTORS - 1) // TILE_SECTORS
        live = job.live_mask()
        self.alive = np.zeros((self.sectors, job.group_size, TPS), dtype=bool)
        for s in range(self.sectors):
            lo, hi = s * TPS, min((s + 1) * TPS, ctx)
            self.alive[s, :, :hi - lo] = live[:, lo:hi]
        self.group = job.group_size
        self.g_max = np.full(self.group, -np.inf)
        self.t_max = {}

    def threshold(self, tile):
        eta = self.g_max.copy()
        for other, values in self.t_max.items():
            if other <= tile:
                eta = np.maximum(eta, values)
        return eta - self.offset

    def score(self, sector, plane, likely=0.0, floor=0.0):
        """Judge one key beat; returns (live, wasted, grade).

        A sector is sure when one of its live pairs has a lower bound at or
        above the threshold, likely when the point that share of the way from
        the lower to the upper bound is, and unlikely when no point at the
        floor share is."""
        alive = self.alive[sector]
        if not alive.any():
            return False, True, 0
        tile = sector // TILE_SECTORS
        lo = sector * TPS
        hi = lo + alive.shape[1]
        eta = self.threshold(tile)
        upper = self.upper[plane][:, lo:hi]
        lower = self.lower[plane][:, lo:hi]
        alive &= ~(upper < eta[:, None])
        bound = np.where(alive, lower, -np.inf).max(axis=1)
        self.t_max[tile] = np.maximum(self.t_max.get(tile, np.full(self.group, -np.inf)), bound)
        grade = SURE if (bound >= eta).any() else 0
        if not grade and likely:
            reach = np.where(alive, lower + likely * (upper - lower), -np.inf).max(axis=1)
            grade = LIKELY if (reach >= eta).any() else 0
        if not grade and floor:
            reach = np.where(alive, lower + floor * (upper - lower), -np.inf).max(axis=1)
            grade = 0 if (reach >= eta).any() else UNLIKELY
        return bool(alive.any()), False, grade

    def retire(self, tile):
        """Commit the tile maximum; returns the kept pairs per sector."""
        t_max = self.t_max.pop(tile, np.full(self.group, -np.inf))
        m_tile = np.maximum(self.g_max, t_max)
        self.g_max = m_tile
        kept = {}
        for s in range(tile * TILE_SECTORS, min((tile + 1) * TILE_SECTORS, self.sectors)):
            lo = s * TPS
            alive = self.alive[s]
            scores = self.scores[:, lo:lo + alive.shape[1]]
            pairs = int((alive & (scores >= (m_tile - self.offset)[:, None])).sum())
            if pairs:
                kept[s] = pairs
        return kept


# ============================================================================
# Port model
# ============================================================================

class PortModel:
    def __init__(self, job, cfg):
        self.cfg = cfg
        self.rng = np.random.default_rng(cfg.seed)
        self.prune = Pruning(job)
        self.job = job
        self.cycle = 0

        # tiles and slots
        self.free_slots = cfg.slots
        self.next_tile = 0
        self.open = deque()                  # open tile numbers, oldest first
        self.tile_unsettled = {}
        self.tile_runs = {}
        self.opening = None                  # [tile, page, allocated in page]
        self.open_wait = 0
        self.gen_queue = deque()
        self.release_queue = deque()
        self.retiring = None

        # runs
        self.ready = deque()
        self.pool = []
        self.run_slots = [None] * cfg.run_table
        self.completed = deque()
        self.split_queue = deque()
        self.order = 0

        # issue side
        self.pipe = deque()                  # (ready cycle, burst)
        self.ids_used = 0
        self.rob_free = cfg.rob_beats
        self.rob_long = 0
        self.rob_value = 0
        self.axi_next = {"key": 0, "value": 0}
        self.release_turn = 0
        self.sure_out = 0
        self.speculative = 0
        self.outstanding = []
        self.issue_order = {"key": deque(), "value": deque()}
        self.results = deque()
        self.value_requests = deque()
        self.xlate_lines = {}
        self.xlate_wait = 0

        # V unit
        self.stage_free = cfg.stage_sectors
        self.value_tiles = deque()
        self.mac_queue = deque()
        self.mac_busy = 0
        self.mac_tile = None
        self.weights = {}                    # kept sectors still to be added, by retired tile
        self.value_beats_left = {}

        # statistics
        self.first_key_ar = None
        self.last_key_beat = None
        self.bus = []
        self.key_beats = 0
        self.value_beats = 0
        self.discarded = 0
        self.issue_state = []
        self.xlate_lookups = 0
        self.xlate_misses = 0
        self.opened_at = []
        self.retired_at = []
        self.reads = []
        self.backlog = 0
        self.backlog_add = 0
        self.backlog_zero = []
        self.tiles_waiting = []
        self.kept_sectors = {}
        self.last_plane = np.full(self.prune.sectors, -1)

    # ------------------------------------------------------------------------
    # Tiles
    # ------------------------------------------------------------------------

    def tile_sectors(self, tile):
        lo = tile * TILE_SECTORS
        return range(lo, min(lo + TILE_SECTORS, self.prune.sectors))

    def open_tiles(self):
        cfg = self.cfg
        if self.open_wait:
            self.open_wait -= 1
            return
        if self.opening is None:
            if (self.next_tile < self.prune.tiles and len(self.open) < cfg.open_tiles
                    and self.free_slots >= PAGE_SECTORS):
                tile = self.next_tile
                self.next_tile += 1
                self.open.append(tile)
                self.tile_unsettled[tile] = len(self.tile_sectors(tile))
                self.tile_runs[tile] = 0
                self.opening = [tile, 0, 0, False]
                self.opened_at.append(self.cycle)
            return
        tile, page, allocated, reserved = self.opening
        lo = tile * TILE_SECTORS + page * PAGE_SECTORS
        size = max(0, min(PAGE_SECTORS, self.prune.sectors - lo))
        if not reserved:
            if self.free_slots >= size:
                self.free_slots -= size
                self.opening[3] = True
            return
        if allocated < size:
            self.opening[2] += 1
            if self.opening[2] < size:
                return
        for first in range(0, size, cfg.burst_cap):
            self.gen_queue.append(Run(-1, tile, page, first, min(cfg.burst_cap, size - first), 0))
        if page == 3:
            self.opening = None
            self.open_wait = 0 if cfg.early_open else 3
        else:
            self.opening = [tile, page + 1, 0, False]

    def retire_tiles(self):
        if self.retiring is not None:
            tile, left = self.retiring
            if left > 0:
                self.retiring[1] -= 1
                return
            self.retiring = None
            self.free_slots += self.retired_slots
            return
        if not self.open:
            return
        tile = self.open[0]
        if len(self.weights) >= self.cfg.weight_tiles:
            return
        if self.tile_unsettled[tile] == 0 and self.tile_runs[tile] == 0 \
                and (self.opening is None or self.opening[0] != tile):
            self.open.popleft()
            self.retired_at.append(self.cycle)
            kept = self.prune.retire(tile)
            self.kept_sectors.update(kept)
            finished = sum(1 for s in self.tile_sectors(tile) if self.prune.alive[s].any())
            self.retired_slots = finished
            self.retiring = [tile, finished * self.cfg.retire_cycles_per_sector]
            self.value_tiles.append((self.cycle + self.cfg.softmax_latency, tile, kept))
            if kept:
                self.weights[tile] = len(kept)

    # ------------------------------------------------------------------------
    # Runs
    # ------------------------------------------------------------------------

    def push_ready(self, run):
        run.order = self.order
        self.order += 1
        self.ready.append(run)

    def complete_runs(self):
        for _ in range(len(self.results)):
            due, run, sector, live, finished, grade = self.results[0]
            if due > self.cycle:
                break
            self.results.popleft()
            run.pending -= 1
            if live:
                run.live.add(sector)
            if finished:
                run.fin.add(sector)
            if grade:
                run.grades[sector] = grade
            if run.pending == 0:
                self.completed.append(run)
        if self.split_queue:
            self.push_ready(self.split_queue.popleft())
        elif self.gen_queue:
            self.push_ready(self.gen_queue.popleft())
        if self.completed and not self.split_queue and len(self.release_queue) < 16:
            run = self.completed.popleft()
            self.run_slots[run.index] = None
            if run.child is not None:
                self.tile_runs[run.tile] -= 1
                return
            sectors = range(run.first, run.first + run.count)
            base = run.tile * TILE_SECTORS + run.page * PAGE_SECTORS
            cont = [i for i in sectors if (base + i) in run.live and (base + i) not in run.fin]
            dead = [i for i in sectors if (base + i) not in run.live]
            settled = run.count - len(cont)
            self.tile_unsettled[run.tile] -= settled
            self.tile_runs[run.tile] -= 1
            for _ in dead:
                self.release_queue.append(1)
            grades = {i: run.grades.get(base + i, 0) for i in cont}
            group = []
            for i in list(sectors) + [None]:
                if i is not None and i in cont and len(group) < self.cfg.burst_cap \
                        and (not group or group[-1] == i - 1) \
                        and not (self.cfg.sure_split and group
                                 and (grades[i] == SURE) != (grades[group[0]] == SURE)):
                    group.append(i)
                    continue
                if group:
                    self.split_queue.append(self.next_run(run, group, grades))
                group = [i] if (i is not None and i in cont) else []
            if group:
                self.split_queue.append(self.next_run(run, group, grades))

    def next_run(self, run, group, grades):
        nxt = Run(-1, run.tile, run.page, group[0], len(group), run.plane + 1)
        nxt.grade = min(grades[i] for i in group)
        return nxt

    def release_slots(self):
        if self.release_queue:
            self.release_queue.popleft()
            self.free_slots += 1

    def refill_pool(self):
        if not self.cfg.late_all_tiles and self.ready and len(self.pool) < self.cfg.pool:
            self.pool.append(self.ready.popleft())

    def age(self, tile):
        return tile - self.open[0] if self.open else 0

    def pick(self):
        """Oldest tile first, longest run when read IDs are scarce."""
        cfg = self.cfg
        ids_scarce = cfg.read_ids - self.ids_used < 8
        best = None
        best_key = None
        for run in (self.ready if cfg.late_all_tiles else self.pool):
            if cfg.long_cap and run.count > cfg.long_run \
                    and self.rob_long + run.count > cfg.long_cap:
                continue
            age = self.age(run.tile)
            if cfg.youngest_first and self.all_open():
                age = -age
            key = (age, -run.count if ids_scarce else 0, run.order)
            if best_key is None or key < best_key:
                best, best_key = run, key
        return best

    def all_open(self):
        return self.next_tile >= self.prune.tiles and self.opening is None

    def lookahead_pick(self, oldest=False, sure=False, dense=False):
        """An issued run with results still to come, in run-table or tile order."""
        tail = (self.cfg.ahead_always or oldest
                or self.next_tile >= self.prune.tiles - self.cfg.tail_tiles)
        limit = self.cfg.tail_ahead if tail else 1
        best = None
        for run in self.run_slots:
            if run is None or not run.issued or run.child is not None or run.plane >= PLANES - 1:
                continue
            if (sure and run.grade != SURE) or (dense and run.plane >= self.cfg.dense_ahead):
                continue
            if self.cfg.depth_by_plane is not None:
                limit = self.cfg.depth_by_plane[run.plane + 1]
            if run.tile == self.prune.tiles - 1 and run.grade != UNLIKELY:
                limit = max(limit, self.cfg.last_depth)
            limit = max(limit, (0, self.cfg.likely_ahead, self.cfg.sure_ahead)[max(0, run.grade)])
            if self.cfg.sure_budget and self.far_over_budget():
                continue
            if (run.grade != SURE or self.cfg.sure_budget) and run.plane >= self.cfg.dense_ahead \
                    and self.over_budget():
                continue
            if oldest and (self.age(run.tile) != 0 or run.plane < self.cfg.oldest_ahead):
                continue
            depth = run.depth
            if tail and self.cfg.tail_renew and run.lookahead and run.parent.pending == 0:
                depth = 0
            if depth < limit and run.pending > 0:
                if not self.cfg.ahead_by_age:
                    return run
                if best is None or (self.age(run.tile), run.plane) < (self.age(best.tile), best.plane):
                    best = run
        return best

    def over_budget(self):
        """Discarded beats, with half the speculative beats in flight, at the budget."""
        cfg = self.cfg
        return bool(cfg.discard_budget) and \
            2 * self.discarded + self.speculative >= 2 * (cfg.discard_budget * self.key_beats + 32)

    def far_over_budget(self):
        """Discarded beats at twice the budget, without the beats in flight."""
        cfg = self.cfg
        return bool(cfg.discard_budget) and \
            self.discarded >= 2 * cfg.discard_budget * self.key_beats + 32

    def lookahead_run(self, parent):
        run = Run(-1, parent.tile, parent.page, parent.first, parent.count, parent.plane + 1,
                  lookahead=True, depth=parent.depth + 1, parent=parent, grade=parent.grade)
        parent.child = run
        self.sure_out += run.grade == SURE
        if self.cfg.sure_budget:
            run.speculative = run.plane > self.cfg.dense_ahead
        else:
            run.speculative = run.grade != SURE
        if run.speculative:
            self.speculative += run.count
        return run

    def engine_issue(self):
        cfg = self.cfg
        if len(self.pipe) >= cfg.pipe_depth:
            return
        free = [i for i, r in enumerate(self.run_slots) if r is None]
        if not free:
            return
        run = self.pick()
        early = None
        if cfg.oldest_ahead and (run is None or self.age(run.tile) > 0) \
                and self.ids_used < cfg.read_ids - 8 and self.rob_free >= 16:
            early = self.lookahead_pick(oldest=True)
        if early is None and (self.ids_used < cfg.sure_first or self.sure_out < cfg.sure_quota) \
                and self.ids_used < cfg.read_ids and self.rob_free >= 16:
            early = self.lookahead_pick(sure=True)
        if early is None and cfg.dense_ahead \
                and self.ids_used < cfg.read_ids and self.rob_free >= 16:
            early = self.lookahead_pick(dense=True)
        if early is not None:
            run = self.lookahead_run(early)
        elif run is not None:
            (self.ready if cfg.late_all_tiles else self.pool).remove(run)
        elif (cfg.lookahead and not self.pool and not self.ready and not self.gen_queue
              and not self.completed and not self.split_queue
              and self.ids_used < cfg.read_ids and self.rob_free >= 16):
            parent = self.lookahead_pick()
            if parent is None:
                return
            run = self.lookahead_run(parent)
        else:
            return
        run.index = free[0]
        self.run_slots[run.index] = run
        self.tile_runs[run.tile] += 1
        run.pending = run.count
        sectors = [run.tile * TILE_SECTORS + run.page * PAGE_SECTORS + run.first + i
                   for i in range(run.count)]
        self.pipe.append((self.cycle + cfg.issue_latency, Burst("key", run.count, run=run,
                                                                   sectors=sectors)))

    # ------------------------------------------------------------------------
    # Translation, values and AR issue
    # ------------------------------------------------------------------------

    def translate(self, page):
        """Cycles until the line of 16 entries holding the page is present.

        Every lookup prefetches the line holding the first page of the next
        tile. Lines are replaced least recently used first."""
        line = page // 16
        self.xlate_lookups += 1
        ready = self.xlate_lines.pop(line, None)
        if ready is None:
            self.xlate_misses += 1
            ready = self.cycle + self.cfg.fill_latency
            self.fill(line)
        self.xlate_lines[line] = ready
        ahead = ((page | 3) + 1) // 16
        # The read-ahead fill needs an ID besides the one of the read that asked
        if ahead != line and ahead not in self.xlate_lines and ahead * 16 < self.prune.sectors // 16 \
                and self.ids_used + 1 < self.cfg.read_ids:
            self.xlate_lines[ahead] = self.cycle + self.cfg.fill_latency
            self.fill(ahead)
        while len(self.xlate_lines) > self.cfg.xlate_lines:
            del self.xlate_lines[next(iter(self.xlate_lines))]
        return max(0, ready - self.cycle)

    def fill(self, line):
        """One beat of 16 block-table entries, with reorder space of its own."""
        burst = Burst("fill", 1, sectors=[line * PAGE_SECTORS])
        burst.issued = self.cycle
        burst.due = self.cycle + self.cfg.latency + 2
        self.ids_used += 1
        self.outstanding.append(burst)
        self.reads.append(burst)
        self.backlog_add += 1

    def value_issue(self):
        cfg = self.cfg
        if self.value_tiles and self.value_tiles[0][0] <= self.cycle:
            _, _, kept = self.value_tiles.popleft()
            for sector in sorted(kept):
                self.value_requests.append((sector, kept[sector]))
        if not self.value_requests or len(self.pipe) >= cfg.pipe_depth:
            return
        if cfg.value_fill and (self.pool or self.ready or self.split_queue) \
                and len(self.weights) < cfg.weight_tiles:
            return

        # One sector a request, split at 4 KiB. Survivors are sparse in these
        # profiles, so runs of adjacent value sectors are left out.
        sector, pairs = self.value_requests[0]
        if self.stage_free < 1 or (cfg.long_cap and self.rob_long + PLANES > cfg.long_cap) \
                or (cfg.value_cap and self.rob_value + PLANES > cfg.value_cap):
            return
        self.value_requests.popleft()
        self.stage_free -= 1
        self.rob_value += PLANES
        offset = 12288 + 768 * (sector % PAGE_SECTORS)
        beat = 0
        while beat < PLANES:
            start = offset + 64 * beat
            room = (4096 - start % 4096) // 64
            beats = min(16, PLANES - beat, room)
            burst = Burst("value", beats, sectors=[sector])
            self.pipe.append((self.cycle + cfg.issue_latency, burst))
            beat += beats
        self.value_beats_left[sector] = (PLANES, pairs)

    def ar_issue(self):
        cfg = self.cfg
        if not self.pipe:
            self.issue_state.append("empty")
            return
        due, burst = self.pipe[0]
        if due > self.cycle:
            self.issue_state.append("pipeline")
            return
        if self.xlate_wait > self.cycle:
            self.issue_state.append("xlate")
            return
        if self.ids_used >= cfg.read_ids:
            self.issue_state.append("ids")
            return
        if self.rob_free < burst.beats:
            self.issue_state.append("rob")
            return
        page = burst.sectors[0] // PAGE_SECTORS
        wait = self.translate(page)
        if wait:
            self.xlate_wait = self.cycle + wait
            self.issue_state.append("xlate")
            return
        self.pipe.popleft()
        self.issue_state.append("issue")
        self.ids_used += 1
        self.rob_free -= burst.beats
        if self._long(burst):
            self.rob_long += burst.beats
        burst.issued = self.cycle
        burst.due = self.cycle + cfg.latency + 2
        shared = cfg.key_ids if burst.kind == "key" else cfg.value_ids
        if shared:
            burst.axi = self.axi_next[burst.kind] % shared + (0 if burst.kind == "key" else cfg.key_ids)
            self.axi_next[burst.kind] += 1
        self.outstanding.append(burst)
        stream = "value" if cfg.stream_release and burst.kind == "value" else "key"
        self.issue_order[stream].append(burst)
        self.reads.append(burst)
        self.backlog_add += burst.beats
        if burst.kind == "key":
            burst.run.issued = True
            if self.first_key_ar is None:
                self.first_key_ar = self.cycle

    def _long(self, burst):
        return burst.beats > self.cfg.long_run

    # ------------------------------------------------------------------------
    # Memory, reorder buffer, lanes and MACs
    # ------------------------------------------------------------------------

    def memory(self):
        # Bursts of one AXI ID return in issue order
        eligible = []
        held = set()
        for b in self.outstanding:
            if b.axi >= 0:
                if b.axi in held:
                    continue
                held.add(b.axi)
            if b.due <= self.cycle:
                eligible.append(b)
        if not eligible:
            self.bus.append(None)
            return
        burst = eligible[int(self.rng.integers(0, len(eligible)))]
        burst.returned += 1
        burst.arrivals.append(self.cycle)
        self.bus.append(burst.kind)
        if burst.returned == burst.beats:
            self.outstanding.remove(burst)
            if burst.kind == "key" and burst.run.lookahead and burst.run.grade == SURE:
                self.sure_out -= 1
            if burst.kind == "fill" or self.cfg.id_at_last:
                self.ids_used -= 1
        if burst.kind == "key":
            self.last_key_beat = self.cycle

    def release(self):
        """One beat a cycle, the streams taking turns."""
        self.release_turn ^= 1
        orders = list(self.issue_order.values())
        for order in orders[self.release_turn:] + orders[:self.release_turn]:
            if not order:
                continue
            head = order[0]
            if head.released < head.returned \
                    and head.arrivals[head.released] + self.cfg.release_latency <= self.cycle:
                break
        else:
            return
        index = head.released
        head.released += 1
        self.rob_free += 1
        if self._long(head):
            self.rob_long -= 1
        if head.kind == "value":
            self.rob_value -= 1
        if head.released == head.beats:
            order.popleft()
            if not self.cfg.id_at_last:
                self.ids_used -= 1
        if head.kind == "key":
            self.key_beats += 1
            run = head.run
            if run.lookahead and run.speculative:
                self.speculative -= 1
            sector = head.sectors[index]
            live, wasted, grade = self.prune.score(sector, run.plane, self.cfg.likely,
                                                   self.cfg.floor)
            if wasted:
                self.discarded += 1
            else:
                self.last_plane[sector] = max(self.last_plane[sector], run.plane)
            finished = live and run.plane == PLANES - 1
            self.results.append((self.cycle + self.cfg.score_latency, run, sector, live, finished,
                                 grade))
        else:
            self.value_beats += 1
            sector = head.sectors[0]
            left, pairs = self.value_beats_left[sector]
            left -= 1
            self.value_beats_left[sector] = (left, pairs)
            if left == 0:
                self.mac_queue.append((pairs, sector // TILE_SECTORS))

    def macs(self):
        if self.mac_busy:
            self.mac_busy -= 1
            if self.mac_busy == 0:
                self.stage_free += 1
                self.weights[self.mac_tile] -= 1
                if self.weights[self.mac_tile] == 0:
                    del self.weights[self.mac_tile]
            return
        if self.mac_queue:
            self.mac_busy, self.mac_tile = self.mac_queue.popleft()

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------

    def account(self):
        """Issue backlog of the port and the cause held at AR in this cycle."""
        self.backlog_zero.append(self.backlog == 0)
        self.tiles_waiting.append(self.next_tile < self.prune.tiles)
        self.backlog = max(0, self.backlog + self.backlog_add - 1)
        self.backlog_add = 0

    def done(self):
        return (self.next_tile >= self.prune.tiles and not self.open and self.retiring is None
                and not self.value_tiles and not self.value_requests and not self.pipe
                and not any(self.issue_order.values()) and not self.mac_queue and self.mac_busy == 0)

    def run(self, limit=200000):
        while not self.done() and self.cycle < limit:
            self.memory()
            self.release()
            self.macs()
            self.complete_runs()
            self.release_slots()
            self.retire_tiles()
            self.open_tiles()
            self.refill_pool()
            self.value_issue()
            self.engine_issue()
            self.ar_issue()
            self.account()
            self.cycle += 1
        if self.cycle >= limit:
            raise RuntimeError(f"schedule model stopped at its {limit}-cycle limit")
        return self.report()

    def report(self):
        lo, hi = self.first_key_ar, self.last_key_beat
        window = self.bus[lo:hi + 1]
        cycles = len(window)
        beats = {kind: sum(1 for b in window if b == kind) for kind in ("key", "value", "fill")}
        discarded = self.discarded
        classes = {
            "scored": beats["key"] - discarded,
            "discarded": discarded,
            "value": beats["value"],
            "fill": beats["fill"],
            "query": 0,
            "descriptor": 0,
        }
        total = sum(classes.values())

        # Idle slots, charged where the issue backlog is empty
        names = {"stall": "ar", "ids": "ids", "rob": "rob", "xlate": "xlate", "empty": "norun",
                 "pipeline": "norun"}
        idle = {cause: 0 for cause in IDLE_CAUSES}
        norun_opening = 0
        for t in range(lo, hi + 1):
            if self.backlog_zero[t]:
                cause = names.get(self.issue_state[t], "other")
                idle[cause] += 1
                norun_opening += cause == "norun" and self.tiles_waiting[t]

        return {
            "cycles": cycles,
            "beats": total,
            "ratio": total / cycles,
            "ratio_useful": (total - discarded) / cycles,
            "discarded_fraction": discarded / max(1, self.key_beats),
            "key_beats": self.key_beats,
            "value_beats": self.value_beats,
            "discarded": discarded,
            "classes": classes,
            "job_classes": {"value": self.value_beats, "query": QUERY_BEATS,
                            "descriptor": DESCRIPTOR_BEATS,
                            "fill": sum(1 for r in self.reads if r.kind == "fill")},
            "idle": idle,
            "norun_opening": norun_opening,
            "lookups": self.xlate_lookups,
            "misses": self.xlate_misses,
            "last_plane": self.last_plane.copy(),
            "kept": self.kept_sectors,
        }


# ============================================================================
# Upper bound
# ============================================================================

def chain_times(cfg, table):
    """Cycles from a sector's plane-0 AR to the arrival and the result of each plane.

    Plane k may be issued once plane k - table[k] - 1 is scored, and planes of a
    sector go to AR in order."""
    ar = []
    scored = []
    for k in range(PLANES):
        parent = k - table[k] - 1
        at = 0 if k == 0 else ar[-1] + 1
        if parent >= 0:
            at = max(at, scored[parent] + cfg.issue_latency)
        ar.append(at)
        scored.append(at + cfg.latency + cfg.release_latency + cfg.score_latency)
    arrival = [at + cfg.latency for at in ar]
    return arrival, scored


def value_reads(sectors):
    """Fewest reads for the values of the kept sectors of one page."""
    reads = 0
    runs = []
    for s in sorted(sectors):
        if runs and runs[-1][1] == s - 1:
            runs[-1][1] = s
        else:
            runs.append([s, s])
    for first, last in runs:
        lo = VALUE_OFFSET + 768 * first
        hi = VALUE_OFFSET + 768 * (last + 1)
        while lo < hi:
            piece = min(hi, (lo // 4096 + 1) * 4096) - lo
            reads += -(-piece // 1024)
            lo += piece
    return reads


def upper_bound(report, cfg, table):
    """Upper bound of the key-window ratio for the death planes of one model run."""
    last = report["last_plane"]
    sectors = len(last)
    fetched = last >= 0

    # Beats that any schedule with these death planes may carry in the window.
    # The last tile retires after every key beat of the job has arrived, so
    # its values come after the window.
    scored = int((last[fetched] + 1).sum())
    discard = max(report["discarded"], int(DISCARD_LIMIT * scored / (1 - DISCARD_LIMIT)))
    last_tile = (sectors - 1) // TILE_SECTORS
    kept = [s for s in report["kept"] if s // TILE_SECTORS != last_tile]
    values = PLANES * len(kept)
    fills = report["job_classes"]["fill"]
    beats = scored + discard + values + fills + QUERY_BEATS + DESCRIPTOR_BEATS

    # Fewest reads: one per run of adjacent live sectors of a page plane
    reads = fills
    pages = (sectors + PAGE_SECTORS - 1) // PAGE_SECTORS
    for page in range(pages):
        span = last[page * PAGE_SECTORS:(page + 1) * PAGE_SECTORS]
        for k in range(PLANES):
            live = np.concatenate(([False], span >= k, [False]))
            reads += int(np.count_nonzero(live[1:] & ~live[:-1]))
        reads += value_reads([s - page * PAGE_SECTORS for s in kept
                              if page * PAGE_SECTORS <= s < (page + 1) * PAGE_SECTORS])

    # Window limits
    port = beats + cfg.latency
    ids = (reads * cfg.latency + beats) / cfg.read_ids
    rob = beats * cfg.latency / cfg.rob_beats

    # A tile opens once enough older sectors have released their slots. Those
    # sectors held a slot for at least their own chain, and their beats came
    # over the port, so either sum sets the earliest opening.
    arrival, done = chain_times(cfg, table)
    planes = last[fetched]
    hold = np.array([done[k] for k in planes])
    tile_of = np.nonzero(fetched)[0] // TILE_SECTORS
    chain = 0.0
    tail = 0.0
    for tile in range(int(tile_of.max()) + 1):
        older = tile_of < tile
        own = int(np.count_nonzero(tile_of == tile))
        released = int(np.count_nonzero(older)) - (cfg.slots - own)
        opened = 0.0
        if released > 0:
            by_slots = np.sort(hold[older])[:released].sum() / cfg.slots
            by_port = cfg.latency + np.sort(planes[older] + 1)[:released].sum()
            opened = max(by_slots, by_port)
        start = opened + cfg.issue_latency
        deepest = int(planes[tile_of == tile].max())
        chain = max(chain, start + arrival[deepest] + 1)
        younger = int((planes[tile_of >= tile] + 1).sum())
        tail = max(tail, start + cfg.latency + younger)

    limits = {"port": port, "ids": ids, "rob": rob, "chain": chain, "tail": tail}
    length = max(limits.values())
    return {"beats": beats, "reads": reads, "scored": scored, "discard": discard,
            "values": values, "fills": fills, "limits": limits,
            "binding": max(limits, key=limits.get), "ratio": beats / length}


# ============================================================================
# Lookahead depth and window
# ============================================================================

WINDOWS = ((64, 256), (96, 384), (128, 512))
DISCARD_LIMIT = 0.05
DEPTH_BY_PLANE = (0, 0, 0, 0, 0, 1, 1, 1, 2, 2, 2, 2)


def depth_table(first, depth, deep=PLANES, deeper=0):
    """No lookahead below plane first, then depth planes ahead, and deeper
    planes ahead from plane deep."""
    return tuple(0 if k < first else (depth if k < deep else deeper) for k in range(PLANES))


def depth_candidates():
    tables = [depth_table(PLANES, 0)]
    for first in range(2, 10):
        for depth in (1, 2, 3, 4):
            tables.append(depth_table(first, depth))
    for deep in (6, 7, 8):
        for deeper in (2, 3, 4, 6):
            tables.append(depth_table(5, 1, deep, deeper))
    return tables


def run_seeds(job, seeds, **settings):
    reports = [PortModel(job, Config(seed=seed, **settings)).run() for seed in seeds]
    mean = {k: float(np.mean([r[k] for r in reports]))
            for k in ("ratio", "ratio_useful", "cycles", "beats", "discarded_fraction")}
    mean["worst"] = min(r["ratio"] for r in reports)
    mean["worst_discarded"] = max(r["discarded_fraction"] for r in reports)
    return mean, reports


def search(profiles, seeds, window):
    """Best depth table whose discarded beats stay under the limit on every run."""
    ids, rob = window
    jobs = {p: perf_job(p) for p in profiles}
    best = None
    for table in depth_candidates():
        figures = {p: run_seeds(jobs[p], seeds, read_ids=ids, rob_beats=rob,
                                depth_by_plane=table)[0] for p in profiles}
        allowed = all(f["worst_discarded"] < DISCARD_LIMIT for f in figures.values())
        score = min(f["ratio"] for f in figures.values())
        print(f"{ids:3d}/{rob:3d} {' '.join(map(str, table))}  "
              + "  ".join(f"{p} {100 * f['ratio']:5.1f}% worst {100 * f['worst']:5.1f}% "
                          f"disc {100 * f['worst_discarded']:4.1f}%" for p, f in figures.items())
              + ("" if allowed else "  over limit"), flush=True)
        if allowed and (best is None or score > best[0]):
            best = (score, table)
    return best


# ============================================================================
# Command line
# ============================================================================

RULES = {
    "build": {},
    "tail": {"tail_ahead": PLANES},
    "tail_renew": {"tail_renew": True},
    "tail_oldest": {"tail_ahead": PLANES, "oldest_ahead": 4},
    "tail_age": {"tail_ahead": PLANES, "ahead_by_age": True},
    "tail_late": {"tail_ahead": PLANES, "late_all_tiles": True},
    "tail_cap": {"tail_ahead": PLANES, "long_cap": 190},
    "tail_open": {"tail_ahead": PLANES, "early_open": True},
    "tail_early": {"tail_ahead": PLANES, "tail_tiles": 2},
    "tail_pool8": {"tail_ahead": PLANES, "pool": 8},
    "ahead_always": {"tail_ahead": PLANES, "ahead_always": True},
    "late_cap": {"late_all_tiles": True, "long_cap": 190},
}


# ============================================================================
# Scheduling policies
# ============================================================================

DENSE_TABLE = (0, 1, 2, 0, 0, 1, 1, 1, 2, 2, 2, 2)
TARGET = 0.90
MARGIN = 0.02

# Each step keeps the steps above it
STEPS = (
    ("depth_table", "present rule, lookahead with no ready run",
     {"depth_by_plane": DEPTH_BY_PLANE}),
    ("axi_order", "key reads on two AXI IDs, values on one", {"key_ids": 2, "value_ids": 1}),
    ("id_at_last", "read ID free at the last beat", {"id_at_last": True}),
    ("run_table", "128 run-table entries", {"run_table": 128}),
    ("dense_ahead", "planes 1 and 2 ahead of ready runs",
     {"dense_ahead": 2, "depth_by_plane": DENSE_TABLE}),
    ("sure_ahead", "sure sectors ahead to plane 11", {"sure_ahead": 11}),
    ("likely_ahead", "likely sectors two planes ahead", {"likely": 0.25, "likely_ahead": 2}),
    ("value_cap", "value reads hold 96 reorder beats", {"value_cap": 96}),
    ("sure_first", "sure lookahead first below 16 IDs", {"sure_first": 16}),
    ("last_tile", "last tile two planes ahead", {"last_depth": 2}),
    ("value_fill", "value reads only with no key run ready", {"value_fill": True}),
    ("weights_4", "weight buffer of four tiles", {"weight_tiles": 4}),
    ("budget", "lookahead past plane 2 held to 3/64", {"discard_budget": 3 / 64}),
)

# Each variant changes the last step
VARIANTS = (
    ("no_budget_27", "no budget, likely at 0.27", {"discard_budget": 0, "likely": 0.27}),
    ("likely_20", "likely at 0.20 of the bound range", {"likely": 0.20}),
    ("likely_29", "likely at 0.29 of the bound range", {"likely": 0.29}),
    ("last_floor", "last tile ahead only above the 0.85 point", {"floor": 0.85}),
    ("last_tile_3", "last tile three planes ahead", {"last_depth": 3}),
    ("sure_first_64", "sure lookahead first at any ID count", {"sure_first": 64}),
    ("sure_quota_16", "and while under 16 such reads", {"sure_quota": 16}),
    ("youngest_first", "youngest tile first after the last page", {"youngest_first": True}),
    ("oldest_first", "oldest tile ahead of younger from plane 3", {"oldest_ahead": 3}),
    ("sure_split", "sure sectors in runs of their own", {"sure_split": True}),
    ("key_ids_1", "key reads on one AXI ID", {"key_ids": 1}),
    ("run_table_64", "64 run-table entries", {"run_table": 64}),
    ("weights_2", "weight buffer of two tiles", {"weight_tiles": 2}),
    ("window_96", "96 IDs and 384 reorder beats", {"read_ids": 96, "rob_beats": 384}),
    ("window_128", "128 IDs and 512 reorder beats", {"read_ids": 128, "rob_beats": 512}),
    ("slots_384", "384 scoreboard slots", {"slots": 384}),
    ("slots_512", "512 scoreboard slots", {"slots": 512}),
)

SINGLE_ORDER = {"stream_release": False, "weight_tiles": 16}

# The rules that the RTL builds. Keys and values share one release order per
# stream there, and the budget stops sure lookahead past plane 2 as well and
# dense lookahead at twice the budget.
RTL_RULES = {
    "key_ids": 2, "value_ids": 1, "id_at_last": True, "run_table": 128,
    "dense_ahead": 2, "depth_by_plane": DENSE_TABLE, "sure_ahead": 11, "sure_first": 16,
    "value_cap": 96, "discard_budget": 4 / 64, "sure_budget": True, "stream_release": False,
}
WIDE = {"read_ids": 128, "rob_beats": 512}


def policy_rows():
    rows = [("single_order", "present rule, one release order",
             {"depth_by_plane": DEPTH_BY_PLANE, **SINGLE_ORDER})]
    settings = {}
    for name, text, change in STEPS:
        settings = {**settings, **change}
        rows.append((name, text, dict(settings)))
    rows.append(("single_128", "single_order at 128 IDs and 512 beats", {**rows[0][2], **WIDE}))
    rows.append(("depth_128", "depth_table at 128 IDs and 512 beats", {**rows[1][2], **WIDE}))
    rows.append(("axi_order_128", "axi_order at 128 IDs and 512 beats", {**rows[2][2], **WIDE}))
    rows.append(("depth_384", "depth_table with 384 slots", {**rows[1][2], "slots": 384}))
    rows.append(("axi_order_384", "axi_order with 384 slots", {**rows[2][2], "slots": 384}))
    for name, text, change in VARIANTS:
        rows.append((name, text, {**settings, **change}))
    rows.append(("rtl", "rules of the RTL", dict(RTL_RULES)))
    return rows


BEST = dict(policy_rows()[len(STEPS)][2])
RULES["policy"] = BEST
RULES["rtl"] = dict(RTL_RULES)
_JOBS = {}


def policy_run(task):
    profile, seed, settings = task
    if profile not in _JOBS:
        _JOBS[profile] = perf_job(profile)
    report = PortModel(_JOBS[profile], Config(seed=seed, **settings)).run()
    return report["ratio"], report["discarded_fraction"], report["idle"]


def policy_table(profiles, seeds):
    """Ratio per profile and seed of every policy, and the discarded share."""
    rows = policy_rows()
    tasks = [(p, s, settings) for _, _, settings in rows for p in profiles for s in seeds]
    with multiprocessing.Pool(2) as pool:
        results = iter(pool.map(policy_run, tasks))
    print(f"{'policy':15} {'change':42} " + " ".join(
        f"{p[:4]:>4} " + " ".join(f"{'s' + str(s):>5}" for s in seeds) + f" {'disc%':>5}"
        for p in profiles) + "  idle slots ar/ids/rob/xlate/norun/other by profile")
    figures = {}
    for name, text, _ in rows:
        ratios = {(p, s): next(results) for p in profiles for s in seeds}
        worst = min(r[0] for r in ratios.values())
        discarded = max(r[1] for r in ratios.values())
        figures[name] = (worst, discarded)
        idle = ["/".join(f"{np.mean([ratios[p, s][2][c] for s in seeds]):.0f}" for c in IDLE_CAUSES)
                for p in profiles]
        print(f"{name:15} {text:42} " + " ".join(
            "     " + " ".join(f"{100 * ratios[p, s][0]:5.1f}" for s in seeds)
            + f" {100 * max(ratios[p, s][1] for s in seeds):5.1f}" for p in profiles)
            + "  " + "  ".join(idle))
    print()
    allowed = [name for name, _, settings in rows[1:len(STEPS) + 1]
               if figures[name][1] < DISCARD_LIMIT]
    best = max(allowed, key=lambda name: figures[name][0])
    print(f"present rule: worst {100 * figures['depth_table'][0]:.1f}%, "
          f"best policy {best}: worst {100 * figures[best][0]:.1f}%, "
          f"discarded {100 * figures[best][1]:.1f}% of key beats")
    if figures[best][0] >= TARGET + MARGIN:
        print(f"{best} reaches {100 * (TARGET + MARGIN):.0f}% on every profile and seed")
    else:
        print(f"no policy reaches {100 * (TARGET + MARGIN):.0f}% on every profile and seed")


def window_table(profiles, seeds, table, slots=256):
    """Beat classes, bound and model figure of each profile and window."""
    print(f"lookahead depth by plane: {' '.join(map(str, table))}, {slots} slots")
    print()
    print(f"{'profile':10} {'window':>7} {'scored':>6} {'disc':>5} {'value':>5} {'fill':>4} "
          f"{'query':>5} {'desc':>4} {'cycles':>6} {'model':>6} {'useful':>6} {'disc%':>5} "
          f"{'bound':>6} {'limit':>5}  idle slots ar/ids/rob/xlate/norun/other")
    rows = []
    for profile in profiles:
        job = perf_job(profile)
        for ids, rob in WINDOWS:
            mean, reports = run_seeds(job, seeds, read_ids=ids, rob_beats=rob, slots=slots,
                                      depth_by_plane=table)
            cfg = Config(read_ids=ids, rob_beats=rob, slots=slots, depth_by_plane=table)
            bounds = [upper_bound(r, cfg, table) for r in reports]
            for report, limit in zip(reports, bounds):
                if report["ratio"] > limit["ratio"]:
                    raise RuntimeError(f"{profile} {ids}/{rob}: model {report['ratio']:.4f} "
                                       f"above its bound {limit['ratio']:.4f}")
            bound = max(bounds, key=lambda b: b["ratio"])
            classes = {k: np.mean([r["classes"][k] for r in reports]) for k in reports[0]["classes"]}
            idle = [np.mean([r["idle"][c] for r in reports]) for c in IDLE_CAUSES]
            print(f"{profile:10} {ids:3d}/{rob:3d} {classes['scored']:6.0f} "
                  f"{classes['discarded']:5.0f} {classes['value']:5.0f} {classes['fill']:4.0f} "
                  f"{classes['query']:5.0f} {classes['descriptor']:4.0f} {mean['cycles']:6.0f} "
                  f"{100 * mean['ratio']:5.1f}% {100 * mean['ratio_useful']:5.1f}% "
                  f"{100 * mean['discarded_fraction']:4.1f}% {100 * bound['ratio']:5.1f}% "
                  f"{bound['binding']:>5}  " + "/".join(f"{v:.0f}" for v in idle))
            mean["norun_opening"] = np.mean([r["norun_opening"] for r in reports])
            rows.append((profile, ids, rob, mean, bound))
    print()
    print("no-ready-run slots while tiles wait to open (the rest come after the last opens)")
    for profile, ids, rob, mean, bound in rows:
        print(f"{profile:10} {ids:3d}/{rob:3d} {mean['norun_opening']:6.0f}")
    print()
    print("bound limits (cycles) and the counts they use, largest over the seeds")
    for profile, ids, rob, mean, bound in rows:
        limits = " ".join(f"{k} {v:.0f}" for k, v in bound["limits"].items())
        print(f"{profile:10} {ids:3d}/{rob:3d} beats {bound['beats']} reads {bound['reads']} "
              f"(scored {bound['scored']}, discard {bound['discard']}, value {bound['values']}, "
              f"fill {bound['fills']})  {limits}")
    return rows


def decision(rows, target=0.90, margin=0.02):
    for ids, rob in WINDOWS:
        figures = [mean["worst"] for _, i, r, mean, _ in rows if (i, r) == (ids, rob)]
        if figures and min(figures) >= target + margin:
            return f"{ids}/{rob}: every profile and seed at {100 * min(figures):.1f}% or more"
    return (f"window stays at {WINDOWS[0][0]}/{WINDOWS[0][1]}: no window up to "
            f"{WINDOWS[-1][0]}/{WINDOWS[-1][1]} reaches {100 * (target + margin):.0f}% in the model")


def main():
    parser = argparse.ArgumentParser(description="closed-loop key-phase schedule model")
    parser.add_argument("--profile", action="append", choices=["gqa", "scattered", "offset_max"])
    parser.add_argument("--rules", action="append", choices=list(RULES))
    parser.add_argument("--slots", type=int, action="append")
    parser.add_argument("--open-tiles", type=int, default=16)
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--search", metavar="IDS/ROB",
                        help="try lookahead depth tables at one window")
    parser.add_argument("--policies", action="store_true",
                        help="figures of the policies of the second attempt")
    args = parser.parse_args()
    profiles = args.profile or ["gqa", "scattered"]
    seeds = range(1, args.seeds + 1)
    if args.policies:
        policy_table(profiles, seeds)
        return
    if args.search:
        window = tuple(int(v) for v in args.search.split("/"))
        print("chosen", search(profiles, seeds, window))
        return
    if not args.rules:
        for slot_count in args.slots or [256]:
            rows = window_table(profiles, seeds, DEPTH_BY_PLANE, slot_count)
            print()
            print("decision with the depth table:", decision(rows))
            print()
        return
    rules_table(args, profiles)


def rules_table(args, profiles):
    rules = args.rules
    slots = args.slots or [256]
    print(f"{'profile':10} {'rules':15} {'slots':>5} {'ratio':>6} {'useful':>6} {'cycles':>6} "
          f"{'key':>5} {'value':>5} {'disc':>4}  idle slots by cause")
    for profile in profiles:
        job = perf_job(profile)
        for rule in rules:
            for slot_count in slots:
                reports = []
                for seed in range(1, args.seeds + 1):
                    cfg = Config(slots=slot_count, open_tiles=args.open_tiles, seed=seed,
                                 **RULES[rule])
                    reports.append(PortModel(job, cfg).run())
                mean = {k: float(np.mean([r[k] for r in reports]))
                        for k in ("ratio", "ratio_useful", "cycles", "key_beats", "value_beats",
                                  "discarded")}
                idle = ", ".join(f"{c} {np.mean([r['idle'][c] for r in reports]):.0f}"
                                 for c in IDLE_CAUSES)
                print(f"{profile:10} {rule:15} {slot_count:5d} {100 * mean['ratio']:5.1f}% "
                      f"{100 * mean['ratio_useful']:5.1f}% {mean['cycles']:6.0f} "
                      f"{mean['key_beats']:5.0f} {mean['value_beats']:5.0f} "
                      f"{mean['discarded']:4.0f}  {idle}")


if __name__ == "__main__":
    main()
