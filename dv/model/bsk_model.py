#!/usr/bin/env python3
# ============================================================================
# bsk_model.py : Bisoke-ATTN transaction-level reference model
# ============================================================================

import math
from dataclasses import dataclass, field
from decimal import Decimal, getcontext, ROUND_FLOOR
from fractions import Fraction

import numpy as np
import ml_dtypes

# ============================================================================
# Constants
# ============================================================================

KEY_BITS       = 12
PLANES         = 12
TILE_TOKENS    = 256
PAGE_TOKENS    = 64
SECTOR_BITS    = 512
MAX_CONTEXT    = 131072
OFFSET_MAX     = (1 << 32) - 1
EXPO_MAX       = 65535
ACC_FRAC_SHIFT = 12
ACC_W          = 58
DEN_W          = 46
UNDERFLOW_EXP  = 28
SCORE_W        = 31
BOUND_W        = 32
QSUM_W         = 19

ST_OK          = 0
ST_DESC_ERROR  = 1
ST_READ_ERROR  = 2
ST_FAULT       = 3
ST_WRITE_ERROR = 4
ST_ABORTED     = 5

BUILDS = {
    0: dict(group=8, clusters=1, rd_ports=1),
    1: dict(group=16, clusters=4, rd_ports=2),
}


def tokens_per_sector(head_dim):
    return SECTOR_BITS // head_dim


def fits_signed(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


# ============================================================================
# exp2 path
# ============================================================================

def exp2_table():
    getcontext().prec = 60
    table = []
    for j in range(65):
        exact = Decimal(65536) * (Decimal(2) ** (Decimal(-j) / Decimal(64)))
        table.append(int((exact + Decimal("0.5")).to_integral_value(rounding=ROUND_FLOOR)))
    return table


T2 = exp2_table()
assert T2[0] == 65536 and T2[64] == 32768


def exponent(d, ls_mant, ls_shift):
    """Unclamped and clamped exponent for a score distance d."""
    raw = (d * ls_mant) >> ls_shift
    return raw, min(raw, EXPO_MAX)


def weight_from_exponent(e):
    k = e >> 10
    g = e & 1023
    j = g >> 4
    r = g & 15
    m = T2[j] - (((T2[j] - T2[j + 1]) * r + 8) >> 4)
    return min(m, 65535), k


def weight(d, ls_mant, ls_shift):
    raw, e = exponent(d, ls_mant, ls_shift)
    m, k = weight_from_exponent(e)
    return m, k, raw > EXPO_MAX


def weight_error_range():
    """Relative error of the weight path against 2^(-x/1024), exhaustive over g.

    For an exponent x in [e, e+1) the hardware weight is m(e) 2^-16 2^-k and
    the exact one 2^(-x/1024), so the ratio lies in
    [m 2^(g/1024), m 2^((g+1)/1024)) / 65536."""
    low = math.inf
    high = -math.inf
    for g in range(1024):
        m, _ = weight_from_exponent(g)
        low = min(low, m / 65536.0 * 2.0 ** (g / 1024.0))
        high = max(high, m / 65536.0 * 2.0 ** ((g + 1) / 1024.0))
    # float64 evaluation margin
    return low - 1.0 - 1e-12, high - 1.0 + 1e-12


WEIGHT_DELTA_LOW, WEIGHT_DELTA_HIGH = weight_error_range()

# ============================================================================
# BF16 rounding of an exact quotient
# ============================================================================


def quotient_to_bf16_bits(numerator, denominator):
    """BF16 bits of numerator / denominator, rounded once to nearest even."""
    if numerator == 0:
        return 0
    negative = (numerator < 0) != (denominator < 0)
    a = abs(numerator)
    b = abs(denominator)

    # exponent with 2^exp <= a / b < 2^(exp + 1)
    exp = a.bit_length() - b.bit_length()
    if (a << max(0, -exp)) < (b << max(0, exp)):
        exp -= 1

    # eight-bit significand and its exact remainder
    shift = 7 - exp
    divisor = b if shift >= 0 else b << -shift
    significand, remainder = divmod(a << max(0, shift), divisor)
    if 2 * remainder > divisor or (2 * remainder == divisor and significand & 1):
        significand += 1
    if significand == 256:
        significand = 128
        exp += 1

    biased = exp + 127
    assert 1 <= biased <= 254
    return (int(negative) << 15) | (biased << 7) | (significand & 0x7F)


def quotient_to_f64_round_to_odd(numerator, denominator):
    """Round numerator / denominator to float64 with round-to-odd.

    Round-to-odd at 53 bits followed by round-to-nearest-even at 8 bits gives
    the correctly rounded BF16 value, because 53 >= 2 * 8 + 2."""
    if numerator == 0:
        return 0.0
    sign = -1.0 if (numerator < 0) != (denominator < 0) else 1.0
    a = abs(numerator)
    b = abs(denominator)
    shift = 60 - (a.bit_length() - b.bit_length())
    if shift >= 0:
        q, r = divmod(a << shift, b)
    else:
        q, r = divmod(a, b << -shift)
    sticky = r != 0
    excess = q.bit_length() - 53
    if excess > 0:
        if q & ((1 << excess) - 1):
            sticky = True
        q >>= excess
        shift -= excess
    if sticky:
        q |= 1
    return sign * math.ldexp(float(q), -shift)


def quotient_to_bf16_bits_f64(numerator, denominator):
    """Float64 path through ml_dtypes, used to cross-check the integer path."""
    value = quotient_to_f64_round_to_odd(numerator, denominator)
    bits = int(np.array([value], dtype=ml_dtypes.bfloat16).view(np.uint16)[0])
    return 0 if bits == 0x8000 else bits


def quotient_to_bf16_bits_direct(numerator, denominator):
    """Rational round-to-nearest-even, used to cross-check the integer path."""
    if numerator == 0:
        return 0
    negative = (numerator < 0) != (denominator < 0)
    x = Fraction(abs(numerator), abs(denominator))
    exp = x.numerator.bit_length() - x.denominator.bit_length()
    if Fraction(2) ** exp > x:
        exp -= 1
    scaled = x / Fraction(2) ** (exp - 7)
    integer = scaled.numerator // scaled.denominator
    rest = scaled - integer
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and integer & 1):
        integer += 1
    if integer == 256:
        integer = 128
        exp += 1
    biased = exp + 127
    assert 1 <= biased <= 254
    return (int(negative) << 15) | (biased << 7) | (integer & 0x7F)


def bf16_to_float(bits):
    return float(np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16)[0])


def bf16_ulp(magnitude):
    if magnitude <= 0.0:
        return 2.0 ** -133
    return 2.0 ** (math.floor(math.log2(magnitude)) - 7)

# ============================================================================
# Job description
# ============================================================================


@dataclass
class Job:
    tag: int
    head_dim: int
    group_size: int
    context_length: int
    positions: list
    offset: int
    ls_mant: int
    ls_shift: int
    tenant: int = 0
    q: np.ndarray = None          # [group_size, H] INT12
    keys: np.ndarray = None       # [tokens, H] INT12, tokens >= context_length
    values: np.ndarray = None     # [tokens, H] INT12
    group: int = 8                # build GROUP

    def visible_end(self):
        ends = []
        for i in range(self.group):
            if i < self.group_size:
                ends.append(min(self.positions[i] + 1, self.context_length))
            else:
                ends.append(0)
        return ends

    def live_mask(self):
        ends = self.visible_end()
        tokens = np.arange(self.context_length)
        return np.array([tokens < ends[i] for i in range(self.group_size)])


@dataclass
class TileRecord:
    tile_number: int
    m_tile: list
    m_valid: list
    g_old: list
    g_old_valid: list
    survivors: list = field(default_factory=list)   # (token, query, score)


@dataclass
class JobResult:
    scores: np.ndarray            # [group_size, context_length] exact S
    live: np.ndarray
    survive: np.ndarray
    tiles: list
    acc: list                     # [group_size][H] Python ints
    den: list
    out_bits: np.ndarray          # [group_size, H] BF16 bits
    survivors: int
    key_beats_no_pruning: int
    value_beats: int
    weight_underflow: int
    rescales: list
    pair_info: dict = None        # (query, token) -> (tile, raw exponent, m, k)
    ref: np.ndarray = None        # float64 dense attention
    bound: np.ndarray = None
    pruned_mass: np.ndarray = None

# ============================================================================
# Integer pipeline
# ============================================================================


def plane_bit(values, plane):
    """bit (11 - plane) of the 12-bit two's complement form"""
    return ((values.astype(np.int64) & 0xFFF) >> (KEY_BITS - 1 - plane)) & 1


def query_sums(q):
    positive = np.where(q > 0, q, 0).sum(axis=1).astype(np.int64)
    negative = np.where(q < 0, q, 0).sum(axis=1).astype(np.int64)
    return positive, negative


def plane_scores(q, keys):
    """A_k, UB_k, LB_k for every plane, shape [12, queries, tokens]."""
    q64 = q.astype(np.int64)
    positive, negative = query_sums(q)
    accum = np.zeros((q.shape[0], keys.shape[0]), dtype=np.int64)
    partial = []
    upper = []
    lower = []
    for plane in range(PLANES):
        dot = q64 @ plane_bit(keys, plane).T
        assert np.all(dot >= -(1 << (QSUM_W - 1))) and np.all(dot < (1 << (QSUM_W - 1)))
        weight_plane = -(1 << 11) if plane == 0 else (1 << (11 - plane))
        accum = accum + weight_plane * dot
        margin = (1 << (11 - plane)) - 1
        partial.append(accum.copy())
        upper.append(accum + positive[:, None] * margin)
        lower.append(accum + negative[:, None] * margin)
    return np.array(partial), np.array(upper), np.array(lower)


def exact_scores(q, keys):
    return q.astype(np.int64) @ keys.astype(np.int64).T


def run_job(job):
    group_size = job.group_size
    head_dim = job.head_dim
    ctx = job.context_length
    keys = job.keys[:ctx]
    values = job.values[:ctx]
    scores = exact_scores(job.q[:group_size], keys)
    live = job.live_mask()
    ends = job.visible_end()
    visible_max = max(ends)
    n_tiles = (visible_max + TILE_TOKENS - 1) // TILE_TOKENS

    for i in range(group_size):
        assert fits_signed(int(scores[i].max()), SCORE_W)
        assert fits_signed(int(scores[i].min()), SCORE_W)

    survive = np.zeros_like(live)
    g_max = [None] * job.group
    acc = [[0] * head_dim for _ in range(group_size)]
    den = [0] * group_size
    rescales = [[] for _ in range(group_size)]   # (tile, raw exponent, m, k)
    tiles = []
    underflow = 0
    pair_info = {}

    for t in range(n_tiles):
        lo = t * TILE_TOKENS
        hi = min(lo + TILE_TOKENS, ctx)
        m_tile = []
        m_valid = []
        g_old = list(g_max)
        for i in range(job.group):
            tile_max = None
            if i < group_size:
                sel = live[i, lo:hi]
                if sel.any():
                    tile_max = int(scores[i, lo:hi][sel].max())
            cands = [x for x in (g_max[i], tile_max) if x is not None]
            m = max(cands) if cands else None
            m_tile.append(m)
            m_valid.append(m is not None)
        record = TileRecord(t, [0 if m is None else m for m in m_tile], m_valid,
                            [0 if g is None else g for g in g_old],
                            [g is not None for g in g_old])

        for i in range(group_size):
            m_cur = m_tile[i]
            if m_cur is None:
                continue
            # rescale before this tile's pairs
            if g_old[i] is not None and m_cur != g_old[i]:
                raw, e = exponent(m_cur - g_old[i], job.ls_mant, job.ls_shift)
                mf, kf = weight_from_exponent(e)
                rescales[i].append((t, raw, mf, kf))
                acc[i] = [(a * mf) >> (16 + kf) for a in acc[i]]
                den[i] = (den[i] * mf) >> (16 + kf)

            sel = np.nonzero(live[i, lo:hi])[0] + lo
            for j in sel:
                s = int(scores[i, j])
                if s < m_cur - job.offset:
                    continue
                survive[i, j] = True
                raw, e = exponent(m_cur - s, job.ls_mant, job.ls_shift)
                m, k = weight_from_exponent(e)
                pair_info[(i, int(j))] = (t, raw, m, k)
                if k >= UNDERFLOW_EXP:
                    underflow += 1
                row = values[j].astype(np.int64)
                contrib = ((m * row) << ACC_FRAC_SHIFT) >> k
                for h in range(head_dim):
                    acc[i][h] += int(contrib[h])
                den[i] += (m << ACC_FRAC_SHIFT) >> k
                record.survivors.append((int(j), i, s))
            g_max[i] = m_cur
        record.survivors.sort()
        tiles.append(record)

    for i in range(group_size):
        assert 0 < den[i] < (1 << DEN_W)
        for a in acc[i]:
            assert fits_signed(a, ACC_W)

    out_bits = np.zeros((group_size, head_dim), dtype=np.uint16)
    for i in range(group_size):
        for h in range(head_dim):
            out_bits[i, h] = quotient_to_bf16_bits(acc[i][h], den[i])

    tps = tokens_per_sector(head_dim)
    surviving_sectors = set()
    for i in range(group_size):
        for j in np.nonzero(survive[i])[0]:
            surviving_sectors.add(int(j) // tps)
    result = JobResult(
        scores=scores, live=live, survive=survive, tiles=tiles, acc=acc, den=den,
        out_bits=out_bits, survivors=int(survive.sum()),
        key_beats_no_pruning=PLANES * ((visible_max + tps - 1) // tps),
        value_beats=PLANES * len(surviving_sectors),
        weight_underflow=underflow, rescales=rescales, pair_info=pair_info)
    dense_reference(job, result)
    return result

# ============================================================================
# Float64 dense attention and the error bound
# ============================================================================


def dense_reference(job, result):
    group_size = job.group_size
    head_dim = job.head_dim
    ctx = job.context_length
    values = job.values[:ctx].astype(np.float64)
    scale = job.ls_mant / 2.0 ** (job.ls_shift + 10)
    ref = np.zeros((group_size, head_dim))
    bound = np.zeros((group_size, head_dim))
    mass = np.zeros(group_size)

    for i in range(group_size):
        vis = np.nonzero(result.live[i])[0]
        s = result.scores[i, vis].astype(np.float64)
        m_exact = s.max()
        w = np.exp2(-(m_exact - s) * scale)
        z = w.sum()
        ref[i] = (w @ values[vis]) / z

        # survivors whose path hit the exponent clamp count as pruned
        stages_max = 1
        kept = []
        neglected = np.zeros(len(vis), dtype=bool)
        for idx, j in enumerate(vis):
            if not result.survive[i, j]:
                neglected[idx] = True
                continue
            tile, raw, _, _ = result.pair_info[(i, int(j))]
            later = [r for r in result.rescales[i] if r[0] > tile]
            if raw > EXPO_MAX or any(r[1] > EXPO_MAX for r in later):
                neglected[idx] = True
                continue
            stages_max = max(stages_max, 1 + len(later))
            kept.append(idx)
        mu = w[neglected].sum() / z
        mass[i] = mu

        v_vis = values[vis]
        range_all = v_vis.max(axis=0) - v_vis.min(axis=0)
        if kept:
            v_kept = v_vis[kept]
            range_kept = v_kept.max(axis=0) - v_kept.min(axis=0)
        else:
            range_kept = np.zeros(head_dim)
        low = (1.0 + WEIGHT_DELTA_LOW) ** stages_max - 1.0
        high = (1.0 + WEIGHT_DELTA_HIGH) ** stages_max - 1.0
        weight_term = (high - low) * range_kept / (2.0 * (1.0 + low))

        truncations = int(result.survive[i].sum()) + len(result.rescales[i])
        v_abs = np.abs(v_vis).max()
        trunc_term = truncations * (1.0 + v_abs) / result.den[i]

        arith = mu * range_all + weight_term + trunc_term
        for h in range(head_dim):
            magnitude = abs(ref[i, h]) + arith[h]
            bound[i, h] = arith[h] + 1.5 * bf16_ulp(magnitude) + 1e-9 * (1.0 + v_abs)
    result.ref = ref
    result.bound = bound
    result.pruned_mass = mass


def spec_bound(job, result):
    """The bound of the interface datasheet, for comparison."""
    out = np.zeros_like(result.bound)
    model = np.vectorize(bf16_to_float)(result.out_bits)
    for i in range(job.group_size):
        vis = np.nonzero(result.live[i])[0]
        v_max = np.abs(job.values[vis]).max()
        eps = 2.0 ** -8 + 2.0 ** -7 * len(result.rescales[i])
        for h in range(job.head_dim):
            magnitude = max(abs(result.ref[i, h]), abs(model[i, h]))
            out[i, h] = (2 * result.pruned_mass[i] * v_max + eps * v_max
                         + 2 * bf16_ulp(magnitude))
    return out


def sector_survival(job, result):
    """Key sectors fetched per plane with an ideal threshold.

    Tiles are taken in order and every plane of a tile is judged against the
    threshold that already includes that plane's lower bounds, so this is the
    least fetching that the pruning rule allows, not a cycle model."""
    ctx = job.context_length
    tps = tokens_per_sector(job.head_dim)
    _, upper, lower = plane_scores(job.q[:job.group_size], job.keys[:ctx])
    live = result.live
    g_max = np.full(job.group_size, -np.inf)
    fetched = np.zeros(PLANES, dtype=np.int64)
    visible_max = max(job.visible_end())
    n_tiles = (visible_max + TILE_TOKENS - 1) // TILE_TOKENS
    for t in range(n_tiles):
        lo, hi = t * TILE_TOKENS, min((t + 1) * TILE_TOKENS, ctx)
        alive = live[:, lo:hi].copy()
        t_max = np.full(job.group_size, -np.inf)
        for plane in range(PLANES):
            any_alive = alive.any(axis=0)
            sectors = np.unique((np.nonzero(any_alive)[0] + lo) // tps)
            fetched[plane] += len(sectors)
            lb = np.where(alive, lower[plane][:, lo:hi], -np.inf)
            t_max = np.maximum(t_max, lb.max(axis=1))
            eta = np.maximum(g_max, t_max) - job.offset
            alive &= ~(upper[plane][:, lo:hi] < eta[:, None])
        g_max = np.maximum(g_max, t_max)
    total = (visible_max + tps - 1) // tps
    return fetched, total


def completion_counters(result):
    return dict(survivors=result.survivors, value_beats=result.value_beats,
                weight_underflow=result.weight_underflow,
                key_beats=result.key_beats_no_pruning)

# ============================================================================
# Descriptor checks
# ============================================================================


def descriptor_ok(desc, group):
    if desc["head_dim"] not in (64, 128):
        return False
    if not 1 <= desc["group_size"] <= group:
        return False
    if not 1 <= desc["context_length"] <= MAX_CONTEXT:
        return False
    for i in range(desc["group_size"]):
        if desc["positions"][i] >= desc["context_length"]:
            return False
    if desc["kv_base"] & 0xFFF:
        return False
    for name in ("q_base", "out_base", "bt_base"):
        if desc[name] & 0x3F:
            return False
    if desc["bt_length"] < (desc["context_length"] + PAGE_TOKENS - 1) // PAGE_TOKENS:
        return False
    return True

# ============================================================================
# Self-check
# ============================================================================


def self_check(seed=1):
    rng = np.random.default_rng(seed)

    # bounds bracket the exact score on every plane
    for head_dim in (64, 128):
        q = rng.integers(-2048, 2048, size=(8, head_dim))
        keys = rng.integers(-2048, 2048, size=(50, head_dim))
        partial, upper, lower = plane_scores(q, keys)
        s = exact_scores(q, keys)
        assert np.array_equal(partial[-1], s)
        assert np.array_equal(upper[-1], s) and np.array_equal(lower[-1], s)
        assert np.all(lower <= s[None]) and np.all(s[None] <= upper)
        for arr in (upper, lower):
            assert np.all(arr >= -(1 << (BOUND_W - 1))) and np.all(arr < (1 << (BOUND_W - 1)))

    # extreme product
    q = np.full((1, 128), -2048)
    keys = np.full((1, 128), -2048)
    partial, upper, lower = plane_scores(q, keys)
    assert partial[-1][0, 0] == 128 * 2048 * 2048

    # BF16 rounding paths agree, ties included
    def rounding_agrees(num, den):
        bits = quotient_to_bf16_bits(num, den)
        return bits == quotient_to_bf16_bits_direct(num, den) == quotient_to_bf16_bits_f64(num, den)

    for _ in range(20000):
        den = int(rng.integers(1, 1 << 45))
        num = int(rng.integers(-(1 << 56), 1 << 56))
        assert rounding_agrees(num, den)
    for mant in range(256, 512):
        for num, den in ((2 * mant + 1, 2), (-(2 * mant + 1), 2 ** 9), (mant * 3 << 40, 6)):
            assert rounding_agrees(num, den)

    # ties to even, the carry into the exponent and the largest quotient
    assert quotient_to_bf16_bits(257, 2) == 0x4300
    assert quotient_to_bf16_bits(259, 2) == 0x4302
    assert quotient_to_bf16_bits(-511, 2) == 0xC380
    assert quotient_to_bf16_bits(1 << 57, 1) == 0x5C00
    assert quotient_to_bf16_bits(-(1 << 57), 1) == 0xDC00
    assert quotient_to_bf16_bits(0, 7) == 0
    assert quotient_to_bf16_bits(1, (1 << 46) - 1) == 0x2880

    # exp2 endpoints
    assert weight(0, 1, 0)[:2] == (65535, 0)
    assert weight(1024, 1, 0)[:2] == (65535, 1)
    assert weight(1023, 1, 0)[:2] == (T2[63] - (((T2[63] - T2[64]) * 15 + 8) >> 4), 0)
    assert WEIGHT_DELTA_LOW > -2e-4 and WEIGHT_DELTA_HIGH < 8e-4

    # full job against a brute-force rational softmax with the same weights
    job = Job(tag=1, head_dim=64, group_size=3, context_length=600,
              positions=[599, 300, 0], offset=40000, ls_mant=3, ls_shift=4,
              q=rng.integers(-300, 300, size=(3, 64)),
              keys=rng.integers(-2048, 2048, size=(640, 64)),
              values=rng.integers(-2048, 2048, size=(640, 64)))
    res = run_job(job)
    for i in range(3):
        assert res.live[i].sum() == min(job.positions[i] + 1, 600)
        running = None
        for t in range(3):
            lo, hi = 256 * t, min(256 * t + 256, 600)
            sel = res.live[i, lo:hi]
            if sel.any():
                tmax = res.scores[i, lo:hi][sel].max()
                running = tmax if running is None else max(running, tmax)
            for j in range(lo, hi):
                expect = bool(res.live[i, j] and res.scores[i, j] >= running - job.offset)
                assert bool(res.survive[i, j]) == expect
    err = np.abs(np.vectorize(bf16_to_float)(res.out_bits) - res.ref)
    assert np.all(err <= res.bound), (err - res.bound).max()
    return True


if __name__ == "__main__":
    self_check()
    print("bsk_model self-check passed")
    print("weight relative error range", WEIGHT_DELTA_LOW, WEIGHT_DELTA_HIGH)
