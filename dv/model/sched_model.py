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
import os
import sys
from collections import deque
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bsk_model as bm  # noqa: E402
import gen_cases  # noqa: E402

PLANES = 12
TILE_SECTORS = 64
PAGE_SECTORS = 16
TPS = 4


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
    order: int = 0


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


# ============================================================================
# Job data
# ============================================================================

def perf_job(profile):
    name = f"top_perf_{profile}"
    case = gen_cases.Case(name, gen_cases.SEEDS[name], "")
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

    def score(self, sector, plane):
        """Judge one key beat; returns (live, wasted)."""
        alive = self.alive[sector]
        if not alive.any():
            return False, True
        tile = sector // TILE_SECTORS
        lo = sector * TPS
        hi = lo + alive.shape[1]
        eta = self.threshold(tile)
        upper = self.upper[plane][:, lo:hi]
        lower = self.lower[plane][:, lo:hi]
        alive &= ~(upper < eta[:, None])
        bound = np.where(alive, lower, -np.inf).max(axis=1)
        self.t_max[tile] = np.maximum(self.t_max.get(tile, np.full(self.group, -np.inf)), bound)
        return bool(alive.any()), False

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
        self.outstanding = []
        self.issue_order = deque()
        self.results = deque()
        self.value_requests = deque()
        self.xlate_lines = {}
        self.xlate_wait = 0

        # V unit
        self.stage_free = cfg.stage_sectors
        self.value_tiles = deque()
        self.mac_queue = deque()
        self.mac_busy = 0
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
        if self.tile_unsettled[tile] == 0 and self.tile_runs[tile] == 0 \
                and (self.opening is None or self.opening[0] != tile):
            self.open.popleft()
            self.retired_at.append(self.cycle)
            kept = self.prune.retire(tile)
            finished = sum(1 for s in self.tile_sectors(tile) if self.prune.alive[s].any())
            self.retired_slots = finished
            self.retiring = [tile, finished * self.cfg.retire_cycles_per_sector]
            self.value_tiles.append((self.cycle + self.cfg.softmax_latency, tile, kept))

    # ------------------------------------------------------------------------
    # Runs
    # ------------------------------------------------------------------------

    def push_ready(self, run):
        run.order = self.order
        self.order += 1
        self.ready.append(run)

    def complete_runs(self):
        for _ in range(len(self.results)):
            due, run, sector, live, finished = self.results[0]
            if due > self.cycle:
                break
            self.results.popleft()
            run.pending -= 1
            if live:
                run.live.add(sector)
            if finished:
                run.fin.add(sector)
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
            group = []
            for i in list(sectors) + [None]:
                if i is not None and i in cont and len(group) < self.cfg.burst_cap \
                        and (not group or group[-1] == i - 1):
                    group.append(i)
                    continue
                if group:
                    self.split_queue.append(Run(-1, run.tile, run.page, group[0], len(group),
                                                run.plane + 1))
                group = [i] if (i is not None and i in cont) else []
            if group:
                self.split_queue.append(Run(-1, run.tile, run.page, group[0], len(group),
                                            run.plane + 1))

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
            key = (self.age(run.tile), -run.count if ids_scarce else 0, run.order)
            if best_key is None or key < best_key:
                best, best_key = run, key
        return best

    def lookahead_pick(self, oldest=False):
        """An issued run with results still to come, in run-table or tile order."""
        tail = (self.cfg.ahead_always or oldest
                or self.next_tile >= self.prune.tiles - self.cfg.tail_tiles)
        limit = self.cfg.tail_ahead if tail else 1
        best = None
        for run in self.run_slots:
            if run is None or not run.issued or run.child is not None or run.plane >= PLANES - 1:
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
        if early is not None:
            parent = early
            run = Run(-1, parent.tile, parent.page, parent.first, parent.count, parent.plane + 1,
                      lookahead=True, depth=parent.depth + 1, parent=parent)
            parent.child = run
        elif run is not None:
            (self.ready if cfg.late_all_tiles else self.pool).remove(run)
        elif (cfg.lookahead and not self.pool and not self.ready and not self.gen_queue
              and not self.completed and not self.split_queue
              and self.ids_used < cfg.read_ids and self.rob_free >= 16):
            parent = self.lookahead_pick()
            if parent is None:
                return
            run = Run(-1, parent.tile, parent.page, parent.first, parent.count, parent.plane + 1,
                      lookahead=True, depth=parent.depth + 1, parent=parent)
            parent.child = run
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
        self.xlate_lines[line] = ready
        ahead = ((page | 3) + 1) // 16
        if ahead != line and ahead not in self.xlate_lines and ahead * 16 < self.prune.sectors // 16:
            self.xlate_lines[ahead] = self.cycle + self.cfg.fill_latency
        while len(self.xlate_lines) > self.cfg.xlate_lines:
            del self.xlate_lines[next(iter(self.xlate_lines))]
        return max(0, ready - self.cycle)

    def value_issue(self):
        cfg = self.cfg
        if self.value_tiles and self.value_tiles[0][0] <= self.cycle:
            _, _, kept = self.value_tiles.popleft()
            for sector in sorted(kept):
                self.value_requests.append((sector, kept[sector]))
        if not self.value_requests or len(self.pipe) >= cfg.pipe_depth:
            return

        # One sector a request, split at 4 KiB. Survivors are sparse in these
        # profiles, so runs of adjacent value sectors are left out.
        sector, pairs = self.value_requests[0]
        if self.stage_free < 1 or (cfg.long_cap and self.rob_long + PLANES > cfg.long_cap):
            return
        self.value_requests.popleft()
        self.stage_free -= 1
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
        self.outstanding.append(burst)
        self.issue_order.append(burst)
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
        eligible = [b for b in self.outstanding if b.due <= self.cycle and b.returned < b.beats]
        if not eligible:
            self.bus.append(None)
            return
        burst = eligible[int(self.rng.integers(0, len(eligible)))]
        burst.returned += 1
        burst.arrivals.append(self.cycle)
        self.bus.append(burst.kind)
        if burst.returned == burst.beats:
            self.outstanding.remove(burst)
        if burst.kind == "key":
            self.last_key_beat = self.cycle

    def release(self):
        if not self.issue_order:
            return
        head = self.issue_order[0]
        if head.released >= head.returned \
                or head.arrivals[head.released] + self.cfg.release_latency > self.cycle:
            return
        index = head.released
        head.released += 1
        self.rob_free += 1
        if self._long(head):
            self.rob_long -= 1
        if head.released == head.beats:
            self.issue_order.popleft()
            self.ids_used -= 1
        if head.kind == "key":
            self.key_beats += 1
            run = head.run
            sector = head.sectors[index]
            live, wasted = self.prune.score(sector, run.plane)
            if wasted:
                self.discarded += 1
            finished = live and run.plane == PLANES - 1
            self.results.append((self.cycle + self.cfg.score_latency, run, sector, live, finished))
        else:
            self.value_beats += 1
            sector = head.sectors[0]
            left, pairs = self.value_beats_left[sector]
            left -= 1
            self.value_beats_left[sector] = (left, pairs)
            if left == 0:
                self.mac_queue.append(pairs)

    def macs(self):
        if self.mac_busy:
            self.mac_busy -= 1
            if self.mac_busy == 0:
                self.stage_free += 1
            return
        if self.mac_queue:
            self.mac_busy = self.mac_queue.popleft()

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------

    def done(self):
        return (self.next_tile >= self.prune.tiles and not self.open and self.retiring is None
                and not self.value_tiles and not self.value_requests and not self.pipe
                and not self.issue_order and not self.mac_queue and self.mac_busy == 0)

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
            self.cycle += 1
        if self.cycle >= limit:
            raise RuntimeError(f"schedule model stopped at its {limit}-cycle limit")
        return self.report()

    def report(self):
        lo, hi = self.first_key_ar, self.last_key_beat
        window = self.bus[lo:hi + 1]
        beats = sum(1 for b in window if b is not None)
        cycles = len(window)
        idle = {}
        lag = self.cfg.latency + 2
        for t, kind in enumerate(window):
            if kind is not None:
                continue
            at = lo + t - lag
            state = self.issue_state[at] if 0 <= at < len(self.issue_state) else "start"
            cause = {"empty": "no runs", "pipeline": "no runs", "issue": "round trip"}.get(state, state)
            idle[cause] = idle.get(cause, 0) + 1
        return {
            "cycles": cycles,
            "beats": beats,
            "ratio": beats / cycles,
            "ratio_useful": (beats - self.discarded) / cycles,
            "key_beats": self.key_beats,
            "value_beats": self.value_beats,
            "discarded": self.discarded,
            "idle": idle,
            "lookups": self.xlate_lookups,
            "misses": self.xlate_misses,
        }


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


def main():
    parser = argparse.ArgumentParser(description="closed-loop key-phase schedule model")
    parser.add_argument("--profile", action="append", choices=["gqa", "scattered", "offset_max"])
    parser.add_argument("--rules", action="append", choices=list(RULES))
    parser.add_argument("--slots", type=int, action="append")
    parser.add_argument("--open-tiles", type=int, default=16)
    parser.add_argument("--seeds", type=int, default=3)
    args = parser.parse_args()
    profiles = args.profile or ["gqa", "scattered"]
    rules = args.rules or ["build", "tail"]
    slots = args.slots or [256]
    print(f"{'profile':10} {'rules':15} {'slots':>5} {'ratio':>6} {'useful':>6} {'cycles':>6} "
          f"{'key':>5} {'value':>5} {'disc':>4}  idle cycles by cause")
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
                causes = {}
                for r in reports:
                    for k, v in r["idle"].items():
                        causes[k] = causes.get(k, 0) + v / len(reports)
                idle = ", ".join(f"{k} {v:.0f}" for k, v in sorted(causes.items(),
                                                                    key=lambda kv: -kv[1]))
                print(f"{profile:10} {rule:15} {slot_count:5d} {100 * mean['ratio']:5.1f}% "
                      f"{100 * mean['ratio_useful']:5.1f}% {mean['cycles']:6.0f} "
                      f"{mean['key_beats']:5.0f} {mean['value_beats']:5.0f} "
                      f"{mean['discarded']:4.0f}  {idle}")


if __name__ == "__main__":
    main()
