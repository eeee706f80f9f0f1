#!/usr/bin/env python3
# ============================================================================
# cov_cases.py : covariance accumulator stimulus and expected values
# ============================================================================
"""Fills the banks of every listed case and computes its normalized covariance."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "chol"))
import chol_model as cm  # noqa: E402

ROW_BEATS = {139: 36, 839: 216}
BANK_DEPTH = 432


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--streams", type=int, default=16)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    banks = args.streams

    lines = []
    count = 0
    for text in pathlib.Path(args.cases).read_text().splitlines():
        fields = text.split()
        if not fields or fields[0].startswith("#"):
            continue
        name, log2n, lra, kbar, symbols, load, ready, flush, seed = fields
        log2n, lra, kbar, symbols = int(log2n), int(lra), int(kbar), int(symbols)
        n = 1 << log2n
        row_beats = ROW_BEATS[lra]
        if n > banks or -(-symbols * n // banks) * row_beats > BANK_DEPTH:
            continue
        rng = np.random.default_rng(int(seed))

        # stream exponents, some far apart so that whole streams align to zero
        stream_exp = [int(e) for e in rng.integers(0, 24, size=16)]
        if n > 1:
            stream_exp[1] = min(31, stream_exp[0] + 17)
        mixing = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))
        words = []
        aligned = [[None] * n for _ in range(symbols)]
        for s in range(symbols):
            source = rng.standard_normal((row_beats * 4, n)) + 1j * rng.standard_normal((row_beats * 4, n))
            mixed = source @ mixing.T
            for a in range(n):
                amplitude = rng.choice([0.2, 0.5] if "small" in name else [300.0, 2000.0, 6000.0])
                re = np.clip(np.round(mixed[:, a].real * amplitude), -16384, 16383).astype(int)
                im = np.clip(np.round(mixed[:, a].imag * amplitude), -16384, 16383).astype(int)
                row = s * n + a
                bank = row % banks
                base = (row // banks) * row_beats
                values = []
                for t in range(row_beats):
                    # one exponent per resource block of three beats
                    block = t // 3
                    offset = 0 if (block == 0 or rng.random() < 0.6) else int(rng.integers(1, 20))
                    if block != 0 and t % 3 != 0:
                        offset = words[-1][2]
                    exponent = max(0, stream_exp[a] - offset)
                    samples = [(int(re[4 * t + j]), int(im[4 * t + j])) for j in range(4)]
                    words.append((bank, base + t, stream_exp[a] - exponent, exponent, samples))
                    shift = stream_exp[a] - exponent
                    values.extend((cm.rnd(i, shift), cm.rnd(q, shift)) for i, q in samples)
                aligned[s][a] = values[kbar:kbar + lra]
        vectors = [[aligned[s][a][k] for a in range(n)] for s in range(symbols) for k in range(lra)]
        acc = cm.accumulate_fast(vectors, n)
        rdd, exponent = cm.normalize(acc, n, int(load))
        order = [(i, j) for j in range(n) for i in range(j, n)]

        lines.append(f"{count} {log2n} {int(lra == 839)} {kbar} {symbols} {load} {ready} {flush}")
        lines.append(" ".join(str(e) for e in stream_exp))
        lines.append(str(len(words)))
        for bank, addr, _offset, exp, samples in words:
            flat = " ".join(f"{i} {q}" for i, q in samples)
            lines.append(f"{bank} {addr} {exp} {flat}")
        lines.append(f"{exponent} {len(order)}")
        for i, j in order:
            lines.append(f"{i} {j} {rdd[(i, j)][0]} {rdd[(i, j)][1]}")
        count += 1
        print(f"case {count - 1} {name}: n={n} lra={lra} kbar={kbar} symbols={symbols} s={exponent}")
    (out / "cases.txt").write_text(f"{count}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
