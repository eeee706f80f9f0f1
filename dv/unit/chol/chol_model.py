#!/usr/bin/env python3
# ============================================================================
# chol_model.py : bit-exact covariance normalization and Cholesky model
# ============================================================================
"""Integer model of the covariance normalization and the Cholesky factor."""

import math

RSQRT_FIRST = 16
RSQRT_LAST = 64
SAT26_MIN = -(1 << 25)
SAT26_MAX = (1 << 25) - 1


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return min(max(value, low), high)


def bit_length(value):
    return value.bit_length()


def rsqrt_entry(t):
    # Half-up rounding of 2^22 / sqrt(t / 64), computed exactly as
    # floor(2^25 / sqrt(t) + 1/2) = floor((2^26 + sqrt(4t)) / (2 sqrt(t))).
    target = (1 << 25) * (1 << 25)
    # value = 2^25 / sqrt(t): find floor(value + 1/2) with integers only
    estimate = int((1 << 25) / math.sqrt(t) + 0.5)
    for candidate in (estimate - 1, estimate, estimate + 1):
        # candidate is correct when (candidate - 1/2)^2 t <= 2^50 < (candidate + 1/2)^2 t
        low = (2 * candidate - 1) ** 2 * t
        high = (2 * candidate + 1) ** 2 * t
        if low <= 4 * target < high:
            return candidate
    raise ValueError(t)


RSQRT_TABLE = {t: rsqrt_entry(t) for t in range(RSQRT_FIRST, RSQRT_LAST + 1)}


def rsqrt(m_value):
    t = m_value >> 18
    f = m_value - (t << 18)
    c0 = RSQRT_TABLE[t]
    c1 = RSQRT_TABLE[t + 1]
    y0 = c0 - (((c0 - c1) * f) >> 18)
    u = (y0 * y0) >> 22
    v = (m_value * u) >> 24
    y1 = (y0 * (3 * (1 << 22) - v)) >> 23
    return y1


# ----------------------------------------------------------------------------
# Covariance normalization
# ----------------------------------------------------------------------------

def normalize(acc, n, load):
    """acc[(i, j)] = (re, im) exact sums, i >= j. Returns (R', s)."""
    largest = max(acc[(i, i)][0] for i in range(n))
    s = bit_length(largest) - 14 if largest > 0 else 0
    out = {}
    for (i, j), (re, im) in acc.items():
        parts = []
        for value in (re, im):
            if s >= 0:
                parts.append(min(max(rnd(value, s), -16383), 16383))
            else:
                parts.append(value << (-s))
        if i == j:
            parts[0] += load
        out[(i, j)] = tuple(parts)
    return out, s


def accumulate(vectors, n):
    """vectors: list of lists of complex integer pairs (re, im) per stream."""
    acc = {}
    for i in range(n):
        for j in range(i + 1):
            re = 0
            im = 0
            for vec in vectors:
                ar, ai = vec[i]
                br, bi = vec[j]
                re += ar * br + ai * bi
                im += ai * br - ar * bi
            acc[(i, j)] = (re, im)
    return acc


def accumulate_fast(vectors, n):
    """Same sums as accumulate, with exact 64-bit NumPy products."""
    import numpy as np

    data = np.array(vectors, dtype=np.int64).reshape(len(vectors), n, 2)
    re = data[:, :, 0]
    im = data[:, :, 1]
    a_re = re.T @ re + im.T @ im
    a_im = im.T @ re - re.T @ im
    return {(i, j): (int(a_re[i, j]), int(a_im[i, j])) for i in range(n) for j in range(i + 1)}


# ----------------------------------------------------------------------------
# Cholesky factor
# ----------------------------------------------------------------------------

class Attempt:
    def __init__(self):
        self.ok = True
        self.fail_column = None
        self.w = {}
        self.diag = []
        self.pivots = []


def factor_attempt(rdd, n, extra_load=0):
    """rdd[(i, k)] = (re, im) loaded Q1.15 values. Returns Attempt."""
    att = Attempt()
    w = att.w
    for k in range(n):
        p = (rdd[(k, k)][0] + extra_load) << 33
        for m in range(k):
            wr, wi = w[(k, m)]
            p -= wr * wr + wi * wi
        att.pivots.append(p)
        if p <= 0 or p < (1 << 30):
            att.ok = False
            att.fail_column = k
            return att
        b = bit_length(p)
        q = (b + 1) >> 1
        m_value = (p << 24) >> (2 * q)
        assert (1 << 22) <= m_value < (1 << 24)
        y1 = rsqrt(m_value)
        re = 24 - q
        rm = rnd(y1, 7)
        de = -re
        if rm == 65536:
            rm = 32768
            re += 1
        dm = min(rnd(m_value * y1, 31), 32767)
        if re > 15:
            att.ok = False
            att.fail_column = k
            return att
        att.diag.append((rm, re, dm, de, q, y1))
        for i in range(k + 1, n):
            gr = rdd[(i, k)][0] << 33
            gi = rdd[(i, k)][1] << 33
            for m in range(k):
                ar, ai = w[(i, m)]
                br, bi = w[(k, m)]
                gr -= ar * br + ai * bi
                gi -= ai * br - ar * bi
            hr = (gr * 4) >> q
            hi = (gi * 4) >> q
            w[(i, k)] = (sat(rnd(hr * y1, 24), 26), sat(rnd(hi * y1, 24), 26))
    return att


IDENTITY_RM = 32768
IDENTITY_DM = 32767


def factor_entries(att, n):
    """Column-order factor stream: list of (diag, row, col, exponent, re, im)."""
    entries = []
    for k in range(n):
        if att is None:
            entries.append((1, k, k, 0, IDENTITY_RM, IDENTITY_DM))
        else:
            rm, re, dm, _de, _q, _y1 = att.diag[k]
            entries.append((1, k, k, re, rm, dm))
        for i in range(k + 1, n):
            if att is None:
                entries.append((0, i, k, 0, 0, 0))
            else:
                wr, wi = att.w[(i, k)]
                entries.append((0, i, k, 0, sat(rnd(wr, 9), 16), sat(rnd(wi, 9), 16)))
    return entries


def factor(rdd, n, retry_load, bypass=False):
    """Returns (entries, retry, fallback, attempts)."""
    if bypass:
        return factor_entries(None, n), False, False, []
    first = factor_attempt(rdd, n)
    if first.ok:
        return factor_entries(first, n), False, False, [first]
    second = factor_attempt(rdd, n, retry_load)
    if second.ok:
        return factor_entries(second, n), True, False, [first, second]
    return factor_entries(None, n), True, True, [first, second]


if __name__ == "__main__":
    for t in (16, 17, 63, 64):
        print(t, RSQRT_TABLE[t])
