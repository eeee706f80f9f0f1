# ============================================================================
# white_model.py : exact model of combining, factor and whitening
# ============================================================================
"""Integer model of coherent combining, the Cholesky factor and forward
substitution, following the arithmetic of the interface specification."""

import math

BANK_DEPTH = 432
ROW_BEATS = {0: 36, 1: 216}
LRA = {0: 139, 1: 839}


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
def rnd(v, n):
    return v if n == 0 else (v + (1 << (n - 1))) >> n


def fl(v, n):
    return v >> n


def sat(v, w):
    hi = (1 << (w - 1)) - 1
    lo = -(1 << (w - 1))
    return hi if v > hi else lo if v < lo else v


def bl(v):
    return v.bit_length()


def sbl(v):
    return (v if v >= 0 else -v - 1).bit_length() + 1


def ceil_log2(n):
    return (n - 1).bit_length()


# ----------------------------------------------------------------------------
# Buffer layout
# ----------------------------------------------------------------------------
def row_place(symbol, stream, streams, num_streams, lra):
    row = symbol * streams + stream
    return row % num_streams, (row // num_streams) * ROW_BEATS[lra]


def pack_word(exponent, samples):
    word = (exponent & 0x1F) << 120
    for j, (i, q) in enumerate(samples):
        word |= ((q & 0x7FFF) << 15 | (i & 0x7FFF)) << (30 * j)
    return word


def unpack_word(word):
    samples = []
    for j in range(4):
        i = (word >> (30 * j)) & 0x7FFF
        q = (word >> (30 * j + 15)) & 0x7FFF
        samples.append((i - (1 << 15) if i >> 14 else i, q - (1 << 15) if q >> 14 else q))
    return (word >> 120) & 0x1F, samples


# ----------------------------------------------------------------------------
# Coherent combining
# ----------------------------------------------------------------------------
def stream_exponents(mem, cfg, num_streams):
    streams = 1 << cfg["streams_log2"]
    exps = [0] * 16
    for a in range(streams):
        for s in range(cfg["symbols"]):
            bank, base = row_place(s, a, streams, num_streams, cfg["lra"])
            for t in range(ROW_BEATS[cfg["lra"]]):
                exps[a] = max(exps[a], unpack_word(mem[bank][base + t])[0])
    return exps


def combine(mem, cfg, num_streams, exps):
    """Returns z[g][k] = list over streams of (i, q) for sequence subcarrier k."""
    streams = 1 << cfg["streams_log2"]
    ncoh, lra, kbar = cfg["ncoh"], cfg["lra"], cfg["kbar"]
    c = ceil_log2(ncoh)
    out = []
    for g in range(cfg["groups"]):
        vectors = []
        for k in range(LRA[lra]):
            sc = kbar + k
            t, p = sc >> 2, sc & 3
            vec = []
            for a in range(streams):
                acc_i = acc_q = 0
                for s in range(g * ncoh, g * ncoh + ncoh):
                    bank, base = row_place(s, a, streams, num_streams, lra)
                    e, samples = unpack_word(mem[bank][base + t])
                    acc_i += rnd(samples[p][0], exps[a] - e)
                    acc_q += rnd(samples[p][1], exps[a] - e)
                vec.append((sat(rnd(acc_i, c), 15), sat(rnd(acc_q, c), 15)))
            vectors.append(vec)
        out.append(vectors)
    return out


# ----------------------------------------------------------------------------
# Cholesky factor
# ----------------------------------------------------------------------------
def _rsqrt_table():
    table = {}
    for t in range(16, 65):
        # round half up of 2^25 / sqrt(t), checked exactly on integers
        k = int(math.floor(2.0**25 / math.sqrt(t) + 0.5))
        while t * (2 * k - 1) ** 2 > 2**52:
            k -= 1
        while t * (2 * k + 1) ** 2 <= 2**52:
            k += 1
        table[t] = k
    return table


RSQRT = _rsqrt_table()


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def conj(a):
    return (a[0], -a[1])


def cholesky(rp, n):
    """rp[i][j] = (re, im) of R' for i >= j. Returns None on failure, else
    (L, rm, re, dm, de) with L[i][j] = (re, im) in Q1.15."""
    w = [[(0, 0)] * n for _ in range(n)]
    L = [[(0, 0)] * n for _ in range(n)]
    rm, rexp, dm, de = [0] * n, [0] * n, [0] * n, [0] * n
    for k in range(n):
        p = rp[k][k][0] * 2**33 - sum(w[k][m][0] ** 2 + w[k][m][1] ** 2 for m in range(k))
        if p <= 0 or p < 2**30:
            return None
        q = (bl(p) + 1) // 2
        M = fl(p * 2**24, 2 * q)
        t = fl(M, 18)
        f = M - t * 2**18
        y0 = RSQRT[t] - fl((RSQRT[t] - RSQRT[t + 1]) * f, 18)
        u = fl(y0 * y0, 22)
        v = fl(M * u, 24)
        y1 = fl(y0 * (3 * 2**22 - v), 23)
        for i in range(k + 1, n):
            g = [rp[i][k][0] * 2**33, rp[i][k][1] * 2**33]
            for m in range(k):
                prod = cmul(w[i][m], conj(w[k][m]))
                g[0] -= prod[0]
                g[1] -= prod[1]
            h = (fl(g[0] * 4, q), fl(g[1] * 4, q))
            w[i][k] = (sat(rnd(h[0] * y1, 24), 26), sat(rnd(h[1] * y1, 24), 26))
            L[i][k] = (sat(rnd(w[i][k][0], 9), 16), sat(rnd(w[i][k][1], 9), 16))
        re_k = 24 - q
        rm_k = rnd(y1, 7)
        de[k] = -re_k
        if rm_k == 65536:
            rm_k = 32768
            re_k += 1
        if re_k > 15:
            return None
        rm[k], rexp[k] = rm_k, re_k
        dm[k] = min(rnd(M * y1, 31), 32767)
    return L, rm, rexp, dm, de


def identity_factor(n):
    return [[(0, 0)] * n for _ in range(n)], [32768] * n, [0] * n, [32767] * n, [0] * n


def factor_stream(factor, n):
    """Entries in column order as (diag, row, col, last, exponent, re, im)."""
    L, rm, rexp, dm, _ = factor
    entries = []
    for k in range(n):
        entries.append([1, k, k, 0, rexp[k], rm[k], dm[k]])
        for i in range(k + 1, n):
            entries.append([0, i, k, 0, 0, L[i][k][0], L[i][k][1]])
    entries[-1][3] = 1
    return entries


def pack_factor(entry):
    diag, row, col, last, exponent, re, im = entry
    return (diag << 46 | row << 42 | col << 38 | last << 37 | exponent << 32
            | (re & 0xFFFF) << 16 | (im & 0xFFFF))


# ----------------------------------------------------------------------------
# Whitening
# ----------------------------------------------------------------------------
def row_scales(rexp, n):
    """G_i: the largest reciprocal exponent of rows 0 to i."""
    scales, largest = [], 0
    for i in range(n):
        largest = max(largest, rexp[i])
        scales.append(largest)
    return scales


def whiten_vector(z, factor, n):
    L, rm, rexp = factor[0], factor[1], factor[2]
    scale = row_scales(rexp, n)
    x = []
    saturated = False
    for i in range(n):
        acc = [z[i][0] * 2**8, z[i][1] * 2**8]
        for j in range(i):
            prod = cmul(L[i][j], x[j])
            acc[0] -= fl(prod[0], 15 - scale[j])
            acc[1] -= fl(prod[1], 15 - scale[j])
        xi = []
        for part in acc:
            value = rnd(part * rm[i], 15 + scale[i] - rexp[i])
            clipped = sat(value, 30)
            saturated |= clipped != value
            xi.append(clipped)
        x.append(tuple(xi))
    return x, saturated


def whiten(z, cfg, factor, exps, identity):
    """Returns (words, rexp, fmax, saturated, xs) with words[(g, t, a)] =
    (exponent, samples) for every sequence beat."""
    streams = 1 << cfg["streams_log2"]
    lra, kbar = cfg["lra"], cfg["kbar"]
    first_beat, last_beat = kbar >> 2, (kbar + LRA[lra] - 1) >> 2
    words, rows, xs = {}, {}, {}
    saturated = False
    for g, vectors in enumerate(z):
        for k, vec in enumerate(vectors):
            xs[(g, k)], hit = whiten_vector(vec, factor, streams)
            saturated |= hit
        for a in range(streams):
            fmax_row = 0
            for t in range(first_beat, last_beat + 1):
                parts = []
                for p in range(4):
                    k = 4 * t + p - kbar
                    parts.append(xs[(g, k)][a] if 0 <= k < LRA[lra] else (0, 0))
                h = max(0, max(sbl(v) for pair in parts for v in pair) - 15)
                base = exps[a] if identity else row_scales(factor[2], streams)[a]
                samples = [(sat(rnd(pi, h), 15), sat(rnd(pq, h), 15)) for pi, pq in parts]
                words[(g, t, a)] = (base + h, samples)
                fmax_row = max(fmax_row, base + h)
            rows[g * streams + a] = fmax_row
    return words, rows, max(rows.values()), saturated, xs
