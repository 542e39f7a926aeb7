#!/usr/bin/env python3
# ============================================================================
# wb_estimate_bound.py : error bound of the writeback quotient estimate
# ============================================================================
"""Runs the normalizer's reciprocal over every 16-bit denominator prefix and
bounds the quotient estimate that the elements form from it. Exits 1 when
the estimate can leave the half BF16 ulp that the exact compare relies on."""

import sys

import numpy as np

# ----------------------------------------------------------------------------
# Widths of bsk_wb_normalize
# ----------------------------------------------------------------------------

INDEX_W = 6
SEED_W = 16
X_W = 16
ERROR_W = 17
RECIP_W = 16
NUM_W = 16


def seed_entry(index):
    divisor = 129 + 2 * index
    quotient, remainder = divmod(1 << 23, divisor)
    return quotient + (2 * remainder >= divisor)


def reciprocal(x):
    seed = np.array([seed_entry(i) for i in range(1 << INDEX_W)], dtype=np.int64)
    s = seed[(x >> (X_W - 1 - INDEX_W)) & ((1 << INDEX_W) - 1)]
    product = x * s
    error = ~(product >> (X_W + SEED_W - ERROR_W)) & ((1 << ERROR_W) - 1)
    return (s * error) >> (SEED_W + ERROR_W - 1 - RECIP_W)


def main():
    x = np.arange(1 << (X_W - 1), 1 << X_W, dtype=np.int64)
    recip = reciprocal(x)
    if recip.max() >= 1 << RECIP_W:
        print(f"reciprocal overflows {RECIP_W} bits")
        return 1

    # The full denominator lies in [x, x + 1) units of 2^-15
    scale = 2.0 ** (RECIP_W + X_W - 1)
    low = (recip * x / scale - 1).min()
    high = (recip * (x + 1) / scale - 1).max()

    # The accumulator keeps NUM_W bits, which lowers the estimate by less
    # than 2^-(NUM_W-1). The quotient is below 2.
    below = 2 * (-low + 2.0 ** (1 - NUM_W))
    above = 2 * max(high, 0.0)
    bound = max(below, above)
    print(f"reciprocal error {low:.3e} to {high:.3e}, estimate within {bound:.3e} "
          f"(2^{np.log2(bound):.2f}) of the quotient")

    # The compare picks between the estimate's mantissa and the one above, so
    # the estimate must stay within half an ulp of the quotient in [0.5, 1)
    if bound >= 2.0 ** -9:
        print("estimate bound exceeds half an ulp")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
