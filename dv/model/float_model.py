# ============================================================================
# float_model.py : float64 reference of the receiver algorithm
# ============================================================================

import math

import numpy as np
import scipy.linalg

from . import lnt_model as lm

PIVOT_FLOOR = 2.0 ** -32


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
    """True-scale samples and stream exponents from the beats of a packet."""
    n = desc.streams
    row_sc = desc.row_beats * 4
    x = np.zeros((n, desc.symbols, row_sc), dtype=complex)
    wexp = np.zeros((n, desc.symbols, row_sc), dtype=np.int64)
    for (a, s), beats in rows.items():
        for b, (data, exponent) in enumerate(beats):
            parts, word_exp, _ = lm.store_beat(data, exponent, lm.sequence_lanes(desc, b))
            raw = lm.beat_samples(data)
            for j in range(4):
                x[a, s, 4 * b + j] = complex(raw[2 * j], raw[2 * j + 1]) * 2.0 ** exponent
                wexp[a, s, 4 * b + j] = word_exp
    seq = slice(desc.kbar, desc.kbar + desc.length)
    stream_exp = wexp[:, :, seq].reshape(n, -1).max(axis=1)
    return x, stream_exp


def detect(desc, profile, root_entry):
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
    out = {}
    for v, (n, wv) in enumerate(peaks):
        p = root_entry * desc.shifts + v
        if p >= desc.preambles:
            continue
        out[p] = (profile[n] * n_out * 256 > desc.threshold * noise, wv, profile[n])
    return out


def process_occasion(desc, rows):
    """Return ({preamble: (detected, timing, peak)}, flags)."""
    x, stream_exp = occasion_samples(desc, rows)
    n = desc.streams
    length = desc.length
    seq = slice(desc.kbar, desc.kbar + length)
    y = x[:, :, seq] / (2.0 ** stream_exp)[:, None, None]

    # covariance
    flat = y.reshape(n, -1)
    acc = flat @ flat.conj().T
    diag_max = float(np.max(np.real(np.diag(acc))))
    s = (math.frexp(diag_max)[1] - 14) if diag_max > 0 else 0
    r_norm = acc / (2.0 ** s) / 32768.0

    # factor with retry and fallback
    flags = 0
    chol = None
    if desc.bypass:
        flags |= lm.FLAG_BYPASS
    else:
        eye = np.eye(n)
        chol = factor(r_norm + desc.load / 32768.0 * eye)
        if chol is None:
            flags |= lm.FLAG_RETRY
            chol = factor(r_norm + (desc.load + desc.retry_load) / 32768.0 * eye)
            if chol is None:
                flags |= lm.FLAG_FALLBACK

    # combining and whitening
    z = y.reshape(n, desc.groups, desc.ncoh, length).sum(axis=2)
    z = z / 2.0 ** ((desc.ncoh - 1).bit_length())
    if chol is None:
        white = z * (2.0 ** stream_exp)[:, None, None]
    else:
        white = scipy.linalg.solve_triangular(chol, z.reshape(n, -1), lower=True)
        white = white.reshape(n, desc.groups, length)

    # correlation and profile
    decisions = {}
    for r, u in enumerate(desc.roots):
        ref = zc_exact(u, length)
        padded = np.zeros((n, desc.groups, desc.nfft), dtype=complex)
        padded[:, :, :length] = white * np.conj(ref)
        profile = (np.abs(np.fft.ifft(padded, axis=-1)) ** 2).sum(axis=(0, 1))
        decisions.update(detect(desc, profile, r))
    return decisions, flags


def whiten_reference(r_loaded, z):
    """Float factor and whitened vectors of a loaded normalized covariance."""
    chol = scipy.linalg.cholesky(r_loaded, lower=True)
    return chol, scipy.linalg.solve_triangular(chol, z, lower=True)
