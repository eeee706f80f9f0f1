#!/usr/bin/env python3
# ============================================================================
# check_zc_dft.py : generator formula against the DFT of the sequence
# ============================================================================
"""Checks, for every root of both lengths, that the reference G(k) of the
interface specification, section 7.6, is the DFT of the time-domain
Zadoff-Chu sequence x_u(n) = exp(-j pi u n (n + 1) / L) divided by its value
at k = 0, both exactly and after rounding to 16 bits."""

import math
import sys

import numpy as np


def round_away(value):
    if value >= 0:
        return int(math.floor(value + 0.5))
    return -int(math.floor(-value + 0.5))


def formula(u, length):
    v = pow(u, -1, length)
    out = np.empty((length, 2), dtype=np.int64)
    for k in range(length):
        m = (v * k) % length
        phi = (u * (m * (m + 1) // 2)) % length
        angle = 2.0 * math.pi * phi / length
        out[k] = (round_away(32767.0 * math.cos(angle)), round_away(32767.0 * math.sin(angle)))
    return out


def main():
    worst_phase = 0.0
    worst_lsb = 0.0
    roots = 0
    for length in (139, 839):
        n = np.arange(length)
        for u in range(1, length):
            x = np.exp(-1j * np.pi * u * n * (n + 1) / length)
            spectrum = np.fft.fft(x)
            normalized = spectrum / spectrum[0]
            g = formula(u, length)
            # Unit magnitude, and phase of 2 pi phi / L
            worst_phase = max(worst_phase, float(np.max(np.abs(np.abs(normalized) - 1.0))))
            expected = 32767.0 * normalized
            error = max(np.max(np.abs(g[:, 0] - expected.real)), np.max(np.abs(g[:, 1] - expected.imag)))
            worst_lsb = max(worst_lsb, float(error))
            # Rounding leaves at most half an LSB per part
            if error > 0.5 + 1e-6:
                print(f"FAIL u={u} L={length}: formula differs from the DFT by {error:.3f} LSB")
                sys.exit(1)
            roots += 1
    print(f"{roots} roots, worst magnitude deviation {worst_phase:.2e}, "
          f"worst rounded difference {worst_lsb:.3f} LSB")
    print("PASS check_zc_dft")


if __name__ == "__main__":
    main()
