#!/usr/bin/env python3
# =============================================================================
# dct_bound.py : integer transforms against the floating-point DCT-II
# =============================================================================
"""Checks each integer forward transform of the specification, and its round
trip through the H.265 inverse transform, against SciPy's orthonormal DCT-II
(and a numpy DST-VII for the luma 4x4) to the bound derived in the test plan.
Exits non-zero when any sample exceeds its bound."""

import argparse
import sys

import numpy as np
from scipy import fft

# =============================================================================
# H.265 matrices
# =============================================================================

# First column of the 32-point matrix, rows 0 to 31 (H.265 clause 8.6.4.2)
FIRST_COLUMN = [64, 90, 90, 90, 89, 88, 87, 85, 83, 82, 80, 78, 75, 73, 70, 67,
                64, 61, 57, 54, 50, 46, 43, 38, 36, 31, 25, 22, 18, 13, 9, 4]

DST4 = np.array([[29, 55, 74, 84],
                 [74, 74, 0, -74],
                 [84, -29, -74, 55],
                 [55, -84, 74, -29]], dtype=np.int64)


def coefficient(angle):
    """Entry of 64*sqrt(2)*cos(pi*angle/64), angle odd multiple of k."""
    angle %= 128
    if angle > 64:
        angle = 128 - angle
    if angle < 32:
        return FIRST_COLUMN[angle]
    return -FIRST_COLUMN[64 - angle]


def matrix32():
    mat = np.zeros((32, 32), dtype=np.int64)
    mat[0, :] = 64
    for k in range(1, 32):
        for j in range(32):
            mat[k, j] = coefficient(k * (2 * j + 1))
    return mat


def dct_matrix(size):
    step = 32 // size
    return matrix32()[::step, :size].copy()


def ortho_dct(size):
    return fft.dct(np.eye(size), type=2, norm="ortho", axis=0)


def ortho_dst7(size):
    k = np.arange(size)[:, None]
    j = np.arange(size)[None, :]
    return 2.0 / np.sqrt(2 * size + 1) * np.sin(
        np.pi * (2 * k + 1) * (j + 1) / (2 * size + 1))


# =============================================================================
# Integer transforms of the specification
# =============================================================================

def rshift_round(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def forward(resid, mat, log2_size, bit_depth):
    s1 = log2_size + bit_depth - 9
    s2 = log2_size + 6
    rows = rshift_round(resid @ mat.T, s1)
    cols = rshift_round(mat @ rows, s2)
    return np.clip(cols, -32768, 32767)


def inverse(coef, mat, bit_depth):
    """Returns the residual and whether the 16-bit stage clip was hit."""
    first = rshift_round(mat.T @ coef, 7)
    clipped = bool(np.any(first > 32767) or np.any(first < -32768))
    first = np.clip(first, -32768, 32767)
    bd_shift = 20 - bit_depth
    return rshift_round(first @ mat, bd_shift), clipped


# =============================================================================
# Bounds
# =============================================================================

def row_l1(mat):
    return np.abs(mat).sum(axis=1).max()


def col_l1(mat):
    return np.abs(mat).sum(axis=0).max()


def bounds(mat, ortho, log2_size, bit_depth):
    """Forward and round-trip bounds of the test plan, section 4."""
    size = 1 << log2_size
    alpha = 2.0 ** (6 + log2_size / 2.0)
    s1 = log2_size + bit_depth - 9
    s2 = log2_size + 6
    max_resid = (1 << bit_depth) - 1
    delta = mat - alpha * ortho
    d1 = row_l1(delta)
    t1 = row_l1(mat)
    c1 = row_l1(ortho)

    matrix_term = max_resid * d1 * (t1 + alpha * c1) / 2.0 ** (s1 + s2)
    rounding_term = 0.5 * t1 / 2.0 ** s2 + 0.5
    forward_bound = matrix_term + rounding_term

    gram = mat.T @ mat / alpha ** 2 - np.eye(size)
    m1 = row_l1(gram)
    bd_shift = 20 - bit_depth
    tc = col_l1(mat)
    trip_bound = (max_resid * (2 * m1 + m1 * m1)
                  + rounding_term * tc * tc / 2.0 ** (7 + bd_shift)
                  + 0.5 * tc / 2.0 ** bd_shift + 0.5)
    return forward_bound, trip_bound


# =============================================================================
# Stimulus
# =============================================================================

def residuals(size, bit_depth, count, rng):
    top = (1 << bit_depth) - 1
    yield np.full((size, size), top, dtype=np.int64)
    yield np.full((size, size), -top, dtype=np.int64)
    checker = np.indices((size, size)).sum(axis=0) % 2
    yield np.where(checker == 1, top, -top).astype(np.int64)
    stripes = np.arange(size)[None, :].repeat(size, axis=0) % 2
    yield np.where(stripes == 1, top, -top).astype(np.int64)
    yield np.where(stripes.T == 1, top, -top).astype(np.int64)
    for _ in range(count):
        yield rng.integers(-top, top + 1, size=(size, size), dtype=np.int64)
    for _ in range(count):
        yield rng.choice([-top, top], size=(size, size)).astype(np.int64)
    for _ in range(count):
        yield rng.integers(-8, 9, size=(size, size), dtype=np.int64)


# =============================================================================
# Main
# =============================================================================

def check(name, mat, ortho, log2_size, bit_depth, count, rng):
    size = 1 << log2_size
    forward_bound, trip_bound = bounds(mat, ortho, log2_size, bit_depth)
    gain = 2.0 ** (15 - bit_depth - log2_size)
    worst_forward = 0.0
    worst_trip = 0
    clip_events = 0

    # The bounds assume no clip, which the row norms guarantee for the forward
    # stages. The inverse first stage is counted instead.
    peak = row_l1(mat) ** 2 * ((1 << bit_depth) - 1)
    no_forward_clip = peak < 32768 * 2 ** (2 * log2_size + bit_depth - 3)
    for resid in residuals(size, bit_depth, count, rng):
        coef = forward(resid, mat, log2_size, bit_depth)
        exact = np.clip(gain * (ortho @ resid @ ortho.T), -32768, 32767)
        worst_forward = max(worst_forward, np.abs(coef - exact).max())
        back, clipped = inverse(coef, mat, bit_depth)
        clip_events += int(clipped)
        worst_trip = max(worst_trip, int(np.abs(back - resid).max()))
    ok = (worst_forward <= forward_bound and worst_trip <= trip_bound
          and no_forward_clip and clip_events == 0)
    print(f"{name:8s} N={size:2d} BitDepth={bit_depth:2d}  "
          f"forward {worst_forward:7.3f} <= {forward_bound:7.3f}  "
          f"round trip {worst_trip:3d} <= {trip_bound:7.3f}  "
          f"clips {clip_events + (0 if no_forward_clip else 1)}  "
          f"{'pass' if ok else 'FAIL'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=200,
                        help="random blocks of each kind per transform")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    passed = 0
    failed = 0
    for bit_depth in (8, 10):
        jobs = [("DST", DST4, ortho_dst7(4), 2)]
        for log2_size in range(2, 6):
            size = 1 << log2_size
            jobs.append(("DCT", dct_matrix(size), ortho_dct(size), log2_size))
        for name, mat, ortho, log2_size in jobs:
            if check(name, mat, ortho, log2_size, bit_depth, args.count, rng):
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
