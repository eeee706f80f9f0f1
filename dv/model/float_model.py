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


def process_occasion(desc, rows, bypass=None, samples=None, floors=None):
    """Return ({preamble: (detected, timing, peak)}, flags).

    bypass overrides CFG.IRC_BYPASS of the descriptor when it is not None,
    samples can hold the result of occasion_samples, and floors, when a list,
    receives the noise floor S / n_out of every root.
    """
    bypass = desc.bypass if bypass is None else bypass
    x, stream_exp = occasion_samples(desc, rows) if samples is None else samples
    n = desc.streams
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
        decisions.update(detect(desc, profile, r, floors))
    return decisions, flags


def whiten_reference(r_loaded, z):
    """Float factor and whitened vectors of a loaded normalized covariance."""
    chol = scipy.linalg.cholesky(r_loaded, lower=True)
    return chol, scipy.linalg.solve_triangular(chol, z, lower=True)
