# ============================================================================
# float_model.py : float64 reference of the receiver algorithm
# ============================================================================

import math

import numpy as np
import scipy.linalg

PIVOT_FLOOR = 2.0 ** -32
LRA_LENGTH = (139, 839)

FLAG_BYPASS = 1 << 1
FLAG_RETRY = 1 << 2
FLAG_FALLBACK = 1 << 3
FLAG_ROOTS_SHORT = 1 << 4


def zc_exact(u, length):
    n = np.arange(length)
    x = np.exp(-1j * np.pi * u * n * (n + 1) / length)
    spectrum = np.fft.fft(x)
    return spectrum / spectrum[0]


def factor(r_loaded):
    """Lower Cholesky factor, None when a pivot is not positive enough."""
    try:
        chol = scipy.linalg.cholesky(r_loaded, lower=True)
    except scipy.linalg.LinAlgError:
        return None
    if np.min(np.real(np.diag(chol))) ** 2 < PIVOT_FLOOR:
        return None
    return chol


def occasion_samples(desc, rows):
    """True-scale samples and stream exponents from the beats of a packet.

    With the sequence source a beat is stored one exponent up when a part of
    its sequence subcarriers needs 16 bits, and the stream exponent is the
    largest stored exponent over words that hold a sequence subcarrier. With
    the preamble-free source every part of the beat decides, over every word.
    """
    n = desc.streams
    length = LRA_LENGTH[desc.lra]
    beats = len(next(iter(rows.values())))
    x = np.zeros((n, desc.symbols, 4 * beats), dtype=complex)
    stream_exp = np.full(n, -1, dtype=np.int64)
    lane = np.arange(4 * beats).reshape(beats, 4)
    in_sequence = (lane >= desc.kbar) & (lane < desc.kbar + length)
    fit_set = np.ones_like(in_sequence) if desc.cov_src else in_sequence
    for (a, s), words in rows.items():
        raw = b"".join(data.to_bytes(16, "little") for data, _ in words)
        parts = np.frombuffer(raw, dtype="<i2").astype(np.int64).reshape(beats, 4, 2)
        exponent = np.array([e for _, e in words], dtype=np.int64)
        scale = 2.0 ** exponent[:, None]
        x[a, s] = ((parts[..., 0] + 1j * parts[..., 1]) * scale).reshape(-1)
        wide = ((parts < -16384) | (parts > 16383)).any(axis=2) & fit_set
        stored = exponent + wide.any(axis=1)
        used = fit_set.any(axis=1)
        stream_exp[a] = max(stream_exp[a], int(stored[used].max()))
    return x, stream_exp


# ----------------------------------------------------------------------------
# Beam mode
# ----------------------------------------------------------------------------


def port_rows_dict(rows):
    """Port rows as a dict, from a dict or from a list of ((port, symbol), beats)."""
    return dict(rows) if not isinstance(rows, dict) else rows


def port_samples(desc, rows):
    """True-scale samples of every port row, shape (ports, symbols, row)."""
    rows = port_rows_dict(rows)
    ports = 1 << desc.ports_log2
    beats = len(next(iter(rows.values())))
    x = np.zeros((ports, desc.symbols, 4 * beats), dtype=complex)
    for (p, s), words in rows.items():
        raw = b"".join(data.to_bytes(16, "little") for data, _ in words)
        parts = np.frombuffer(raw, dtype="<i2").astype(float).reshape(beats, 4, 2)
        scale = 2.0 ** np.array([e for _, e in words], dtype=float)[:, None]
        x[p, s] = ((parts[..., 0] + 1j * parts[..., 1]) * scale).reshape(-1)
    return x


def weight_matrix(weights, beams, ports):
    """Complex W[b][p] from Q1.15 (I, Q) pairs indexed [b][p]."""
    w = np.asarray(weights, dtype=float)[:beams, :ports]
    return (w[..., 0] + 1j * w[..., 1]) / 32768.0


def stream_exponents(desc, x):
    """Smallest exponent per stream that holds its named words in 15 bits.

    The float pipeline uses it only as a scale, which the whitening removes.
    """
    length = LRA_LENGTH[desc.lra]
    named = np.ones(x.shape[2], dtype=bool)
    if not desc.cov_src:
        words = np.zeros(x.shape[2] // 4, dtype=bool)
        lane = np.arange(x.shape[2])
        words[lane[(lane >= desc.kbar) & (lane < desc.kbar + length)] // 4] = True
        named = np.repeat(words, 4)
    peak = np.maximum(np.abs(x.real), np.abs(x.imag))[:, :, named].reshape(x.shape[0], -1)
    peak = peak.max(axis=1)
    return np.array([max(0, math.ceil(math.log2((v + 1.0) / 16384.0))) if v > 0 else 0
                     for v in peak], dtype=np.int64)


def beam_samples(desc, weights, rows):
    """Beams y_b = sum over p of W[b][p] x_p in float64, with their scale exponents."""
    x = port_samples(desc, rows)
    w = weight_matrix(weights, 1 << desc.streams_log2, x.shape[0])
    y = np.einsum("bp,psk->bsk", w, x)
    return y, stream_exponents(desc, y)


def all_port_samples(desc, rows):
    """Every port as a stream, for interference rejection over all ports."""
    x = port_samples(desc, rows)
    return x, stream_exponents(desc, x)


def free_bins(desc, row):
    """Row subcarriers outside the sequence, 5 or 25 per row."""
    mask = np.ones(row, dtype=bool)
    mask[desc.kbar:desc.kbar + LRA_LENGTH[desc.lra]] = False
    return mask


def detect(desc, profile, root_entry, floors=None):
    length = desc.length
    nfft = desc.nfft
    ncs = desc.ncs_eff
    bins = np.arange(nfft)
    peaks = []
    for v in range(desc.shifts):
        wv = (bins * length + v * ncs * nfft) % (length * nfft)
        members = np.nonzero(wv < ncs * nfft)[0]
        best = members[np.argmax(profile[members])]
        peaks.append((int(best), int(wv[best])))
    window = np.zeros(nfft, dtype=bool)
    for n, _ in peaks:
        for d in range(-desc.window, desc.window + 1):
            window[(n + d) % nfft] = True
    n_out = int(np.count_nonzero(~window))
    noise = float(profile[~window].sum())
    if floors is not None:
        floors.append(noise / n_out if n_out else 0.0)
    out = {}
    for v, (n, wv) in enumerate(peaks):
        p = root_entry * desc.shifts + v
        if p >= desc.preambles:
            continue
        out[p] = (profile[n] * n_out * 256 > desc.threshold * noise, wv, profile[n])
    return out


# ----------------------------------------------------------------------------
# Restricted cyclic-shift sets
# ----------------------------------------------------------------------------

SET_TYPE_A = 1
SET_TYPE_B = 2
TERM_OFFSETS = {SET_TYPE_A: (-1, 0, 1), SET_TYPE_B: (-2, -1, 0, 1, 2)}
GHOST_ORDER = (0, -1, 1, -2, 2)


def root_distance(u, length=839):
    """Shift distance du and sign s of root u."""
    q = next(m for m in range(1, length) if (u * m) % length == 1)
    return (q, 1) if q < length / 2 else (length - q, -1)


def _case_a1(du, ncs, big):
    n_shift = du // ncs
    d_start = 2 * du + n_shift * ncs
    n_group = big // d_start
    return dict(n_shift=n_shift, d_start=d_start, n_group=n_group,
                nb_shift=max((big - 2 * du - n_group * d_start) // ncs, 0))


def _case_a2(du, ncs, big):
    n_shift = (big - 2 * du) // ncs
    d_start = big - 2 * du + n_shift * ncs
    n_group = du // d_start
    return dict(n_shift=n_shift, d_start=d_start, n_group=n_group,
                nb_shift=min(max((du - n_group * d_start) // ncs, 0), n_shift))


def _case_b1(du, ncs, big):
    n_shift = du // ncs
    d_start = 4 * du + n_shift * ncs
    n_group = big // d_start
    return dict(n_shift=n_shift, d_start=d_start, n_group=n_group,
                nb_shift=max((big - 4 * du - n_group * d_start) // ncs, 0))


def _case_b2(du, ncs, big):
    n_shift = (big - 4 * du) // ncs
    d_start = big - 4 * du + n_shift * ncs
    n_group = du // d_start
    return dict(n_shift=n_shift, d_start=d_start, n_group=n_group,
                nb_shift=min(max((du - n_group * d_start) // ncs, 0), n_shift))


def _case_b3(du, ncs, big):
    n_shift = (4 * du - big) // ncs
    d_start = 4 * du - big + n_shift * ncs
    n_group = du // d_start
    nb_shift = max((big - 3 * du - n_group * d_start) // ncs, 0)
    nbb_shift = min(du - n_group * d_start, 4 * du - big - nb_shift * ncs) // ncs
    one = min(1, nb_shift)
    nbbb_shift = ((1 - one) * (du - n_group * d_start)
                  + one * (4 * du - big - nb_shift * ncs)) // ncs - nbb_shift
    return dict(n_shift=n_shift, d_start=d_start, n_group=n_group, nb_shift=nb_shift,
                nbb_shift=nbb_shift, nbbb_shift=nbbb_shift,
                db_start=big - 3 * du + n_group * d_start + nb_shift * ncs,
                dbb_start=big - 2 * du + n_group * d_start + nbb_shift * ncs)


def _case_b4(du, ncs, big):
    n_shift = (big - 3 * du) // ncs
    d_start = big - 3 * du + n_shift * ncs
    n_group = du // d_start
    nb_shift = max((4 * du - big - n_group * d_start) // ncs, 0)
    return dict(n_shift=n_shift, d_start=d_start, n_group=n_group, nb_shift=nb_shift,
                nbb_shift=min(du - n_group * d_start, big - 3 * du - nb_shift * ncs) // ncs,
                db_start=du + n_group * d_start + nb_shift * ncs)


def _case_b5(du, ncs, big):
    n_shift = (3 * du - big) // ncs
    d_start = 3 * du - big + n_shift * ncs
    n_group = du // d_start
    return dict(n_shift=n_shift, d_start=d_start, n_group=n_group,
                nb_shift=max((big - 2 * du - n_group * d_start) // ncs, 0))


def _case_b6(du, ncs, big):
    n_shift = (big - 2 * du) // ncs
    d_start = 2 * (big - 2 * du) + n_shift * ncs
    n_group = (big - du) // d_start
    return dict(n_shift=n_shift, d_start=d_start, n_group=n_group,
                nb_shift=max((3 * du - big - n_group * d_start) // ncs, 0))


def plan_case(du, ncs, cs_set, length=839):
    """Name and variables of the first case whose condition holds, or (None, {})."""
    big = length
    if cs_set == SET_TYPE_A:
        cases = (("A1", ncs <= du and 3 * du < big, _case_a1),
                 ("A2", 3 * du >= big and 2 * du <= big - ncs, _case_a2))
    else:
        cases = (("B1", ncs <= du and 5 * du < big, _case_b1),
                 ("B2", 5 * du >= big and 4 * du <= big - ncs, _case_b2),
                 ("B3", 4 * du >= big + ncs and 7 * du < 2 * big, _case_b3),
                 ("B4", 7 * du >= 2 * big and 3 * du <= big - ncs, _case_b4),
                 ("B5", 3 * du >= big + ncs and 5 * du < 2 * big, _case_b5),
                 ("B6", 5 * du >= 2 * big and 2 * du <= big - ncs, _case_b6))
    for name, holds, variables in cases:
        if holds:
            return name, variables(du, ncs, big)
    return None, {}


def plan_starts(du, ncs, cs_set, length=839):
    """Starts C_v of every cyclic shift of a root in a restricted set."""
    _, var = plan_case(du, ncs, cs_set, length)
    get = var.get
    first = get("n_shift", 0) * get("n_group", 0) + get("nb_shift", 0)
    second = get("nbb_shift", 0)
    starts = []
    for v in range(first + second + get("nbbb_shift", 0)):
        if v < first:
            group, inner = divmod(v, var["n_shift"])
            starts.append(var["d_start"] * group + inner * ncs)
        elif v < first + second:
            starts.append(var["db_start"] + (v - first) * ncs)
        else:
            starts.append(var["dbb_start"] + (v - first - second) * ncs)
    return starts


def walk_roots(desc):
    """Walked roots with their starts and first preamble, the count searched and the short flag."""
    walked = []
    base = 0
    for r, u in enumerate(desc.roots):
        du, sign = root_distance(u, desc.length)
        starts = plan_starts(du, desc.ncs, desc.cs_set, desc.length)
        walked.append(dict(r=r, u=u, du=du, sign=sign, starts=starts, base=base))
        base += len(starts)
        if base >= desc.preambles:
            break
    return walked, min(desc.preambles, base), base < desc.preambles


def ghost_bins(du, terms, nfft=1024, length=839):
    return {k: int(math.floor(k * du * nfft / length + 0.5)) for k in terms}


def restricted_zones(desc, profile, root, combine=True, floors=None):
    """Peak, ghost term, timing and noise floor of every zone of a correlated root."""
    length = desc.length
    nfft = desc.nfft
    span = length * nfft
    du = root["du"]
    terms = TERM_OFFSETS[desc.cs_set] if combine else (0,)
    offset = ghost_bins(du, terms, nfft, length)
    bins = np.arange(nfft)

    # zone peaks on the combined metric
    peaks = []
    for start in root["starts"]:
        wv = (bins * length + start * nfft) % span
        members = np.nonzero(wv < desc.ncs * nfft)[0]
        metric = sum(profile[(members + offset[k]) % nfft] for k in terms)
        order = np.lexsort((wv[members], -metric))
        peak_bin = int(members[order[0]])
        k_star = 0
        best = -1.0
        for k in GHOST_ORDER:
            if k in offset and profile[(peak_bin + offset[k]) % nfft] > best:
                k_star = k
                best = profile[(peak_bin + offset[k]) % nfft]
        moved = (peak_bin + offset[k_star]) % nfft
        timing = ((moved * length + start * nfft) % span - k_star * du * nfft) % span
        peaks.append((float(metric[order[0]]), peak_bin, k_star, int(timing)))

    # window set over every term of every zone
    window = np.zeros(nfft, dtype=bool)
    for _, peak_bin, _, _ in peaks:
        for g in offset.values():
            window[(peak_bin + g + np.arange(-desc.window, desc.window + 1)) % nfft] = True
    n_out = int(np.count_nonzero(~window))
    noise = float(profile[~window].sum())
    if floors is not None:
        floors.append(noise / n_out if n_out else 0.0)
    return [dict(preamble=root["base"] + v, root_entry=root["r"], shift=v, metric=metric,
                 timing=timing, ghost=root["sign"] * k_star, n_out=n_out, noise=noise,
                 terms=len(terms))
            for v, (metric, _, k_star, timing) in enumerate(peaks)]


def whiten_occasion(desc, samples, bypass):
    """Whitened groups (streams, groups, LRA) and flags of an occasion."""
    x, stream_exp = samples
    n = x.shape[0]
    length = LRA_LENGTH[desc.lra]
    seq = slice(desc.kbar, desc.kbar + length)
    aligned = x / (2.0 ** stream_exp)[:, None, None]
    y = aligned[:, :, seq]

    # covariance
    if desc.cov_src:
        flat = aligned[:, :, free_bins(desc, x.shape[2])].reshape(n, -1)
    else:
        flat = y.reshape(n, -1)
    acc = flat @ flat.conj().T
    diag_max = float(np.max(np.real(np.diag(acc))))
    s = (math.frexp(diag_max)[1] - 14) if diag_max > 0 else 0
    r_norm = acc / (2.0 ** s) / 32768.0

    # factor with retry and fallback
    flags = 0
    chol = None
    if bypass:
        flags |= FLAG_BYPASS
    else:
        eye = np.eye(n)
        chol = factor(r_norm + desc.load / 32768.0 * eye)
        if chol is None:
            flags |= FLAG_RETRY
            chol = factor(r_norm + (desc.load + desc.retry_load) / 32768.0 * eye)
            if chol is None:
                flags |= FLAG_FALLBACK

    # combining and whitening
    z = y.reshape(n, desc.groups, desc.ncoh, length).sum(axis=2)
    z = z / 2.0 ** ((desc.ncoh - 1).bit_length())
    if chol is None:
        return z * (2.0 ** stream_exp)[:, None, None], flags
    white = scipy.linalg.solve_triangular(chol, z.reshape(n, -1), lower=True)
    return white.reshape(n, desc.groups, length), flags


def root_profile(desc, white, u):
    """Power delay profile of one root, summed over streams and groups."""
    length = LRA_LENGTH[desc.lra]
    padded = np.zeros(white.shape[:2] + (desc.nfft,), dtype=complex)
    padded[:, :, :length] = white * np.conj(zc_exact(u, length))
    return (np.abs(np.fft.ifft(padded, axis=-1)) ** 2).sum(axis=(0, 1))


def detect_occasion(desc, white, floors=None, combine=True, zones=None, ghosts=None):
    """Decisions of every searched preamble, and the roots-short flag.

    With combine False a restricted set is searched on its main windows alone.
    zones, when a list, receives the statistics of every searched zone, and
    ghosts, when a dict, the ghost position of every searched preamble.
    """
    decisions = {}
    if not desc.cs_set:
        for r, u in enumerate(desc.roots):
            decisions.update(detect(desc, root_profile(desc, white, u), r, floors))
        return decisions, 0
    walked, _, short = walk_roots(desc)
    for root in walked:
        if not root["starts"]:
            continue
        profile = root_profile(desc, white, root["u"])
        for zone in restricted_zones(desc, profile, root, combine, floors):
            if zone["preamble"] >= desc.preambles:
                continue
            detected = zone["metric"] * zone["n_out"] * 256 > \
                desc.threshold * zone["terms"] * zone["noise"]
            decisions[zone["preamble"]] = (detected, zone["timing"], zone["metric"])
            if zones is not None:
                zones.append(zone)
            if ghosts is not None:
                ghosts[zone["preamble"]] = zone["ghost"]
    return decisions, FLAG_ROOTS_SHORT if short else 0


def process_occasion(desc, rows, bypass=None, samples=None, floors=None, combine=True,
                     ghosts=None, weights=None, all_ports=False):
    """Return ({preamble: (detected, timing, peak)}, flags).

    bypass overrides CFG.IRC_BYPASS of the descriptor when it is not None,
    samples can hold the result of occasion_samples, and floors, when a list,
    receives the noise floor S / n_out of every correlated root. combine False
    searches a restricted set on its main windows alone, a model option for
    the Doppler study, and ghosts, when a dict, receives the ghost positions.
    A beam-mode descriptor takes port rows and the weights indexed [b][p],
    and all_ports True whitens over every port instead of the beams, a bound
    that the block itself does not offer.
    """
    bypass = desc.bypass if bypass is None else bypass
    if samples is None and getattr(desc, "ports_log2", 0):
        samples = all_port_samples(desc, rows) if all_ports \
            else beam_samples(desc, weights, rows)
    samples = occasion_samples(desc, rows) if samples is None else samples
    white, flags = whiten_occasion(desc, samples, bypass)
    decisions, short = detect_occasion(desc, white, floors, combine, ghosts=ghosts)
    return decisions, flags | short


def whiten_reference(r_loaded, z):
    """Float factor and whitened vectors of a loaded normalized covariance."""
    chol = scipy.linalg.cholesky(r_loaded, lower=True)
    return chol, scipy.linalg.solve_triangular(chol, z, lower=True)
