#!/usr/bin/env python3
# ============================================================================
# chol_cases.py : Cholesky engine stimulus and expected values
# ============================================================================
"""Builds the loaded covariance of every listed case and its expected factor."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import chol_model as cm  # noqa: E402

SYMBOL_VECTORS = 12 * 139
PEAK = 12000


def quantize(y, scale):
    y = y * scale
    re = np.clip(np.round(y.real), -16384, 16383).astype(np.int64)
    im = np.clip(np.round(y.imag), -16384, 16383).astype(np.int64)
    return re, im


def gram(re, im):
    a_re = re.T @ re + im.T @ im
    a_im = im.T @ re - re.T @ im
    n = re.shape[1]
    return {(i, j): (int(a_re[i, j]), int(a_im[i, j])) for i in range(n) for j in range(i + 1)}


def to_matrix(rdd, n):
    mat = np.zeros((n, n), dtype=complex)
    for (i, j), (re, im) in rdd.items():
        mat[i, j] = complex(re, im)
        mat[j, i] = complex(re, -im)
    return mat / 32768.0


def samples(kind, n, noise, rng, interferers):
    count = SYMBOL_VECTORS
    cplx = lambda *shape: (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)
    y = noise * cplx(count, n)
    if kind in ("rank1", "multi"):
        gains = [1.0, 0.5, 0.25, 0.125][:interferers]
        for gain in gains:
            y += gain * np.outer(cplx(count), cplx(n))
    else:
        y += np.outer(cplx(count), 0.3 * cplx(n))
    return y


def build(kind, n, target, load, rng):
    if kind == "identity":
        rdd = {(i, j): ((12000 + load) if i == j else 0, 0) for i in range(n) for j in range(i + 1)}
        return rdd, -3
    if kind == "indefinite":
        # a tiny first diagonal under a full-scale off-diagonal saturates W
        rdd = {(i, j): (16000 + load if i == j else int(rng.integers(-300, 300)),
                        0 if i == j else int(rng.integers(-300, 300)))
               for i in range(n) for j in range(i + 1)}
        rdd[(0, 0)] = (2, 0)
        rdd[(1, 0)] = (16383, -16383)
        return rdd, 3
    interferers = 1 if kind == "rank1" else 3
    if kind in ("random", "bypass"):
        y = samples("random", n, 1.0, rng, 0)
    elif kind == "duplicate":
        y = samples("random", n, 1.0, rng, 0)
        y[:, 5] = y[:, 2]
    else:
        # bisection on the noise level for the loaded condition number
        low, high = -6.0, 1.0
        base = rng.integers(1 << 30)
        for _ in range(30):
            mid = 0.5 * (low + high)
            y = samples(kind, n, 10.0 ** mid, np.random.default_rng(base), interferers)
            rdd, _ = normalized(y, load)
            cond = np.linalg.cond(to_matrix(rdd, n))
            if cond > target:
                low = mid
            else:
                high = mid
        y = samples(kind, n, 10.0 ** high, np.random.default_rng(base), interferers)
    return normalized(y, load)


def normalized(y, load):
    scale = PEAK / max(np.abs(y.real).max(), np.abs(y.imag).max())
    re, im = quantize(y, scale)
    n = y.shape[1]
    return cm.normalize(gram(re, im), n, load)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--streams", type=int, default=16)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    records = []
    lines = []
    for text in pathlib.Path(args.cases).read_text().splitlines():
        fields = text.split()
        if not fields or fields[0].startswith("#"):
            continue
        name, kind, log2n, target, load, retry_load, seed = fields
        log2n = int(log2n)
        n = 1 << log2n
        if n > args.streams:
            continue
        rng = np.random.default_rng(int(seed))
        rdd, exponent = build(kind, n, float(target), int(load), rng)
        bypass = kind == "bypass"
        entries, retry, fallback, attempts = cm.factor(rdd, n, int(retry_load), bypass)
        fails = sum(1 for att in attempts if not att.ok)
        order = [(i, j) for j in range(n) for i in range(j, n)]
        lines.append(f"{len(records)} {log2n} {retry_load} {int(bypass)} {load} {len(order)}")
        for index, (i, j) in enumerate(order):
            re, im = rdd[(i, j)]
            last = int(index == len(order) - 1)
            lines.append(f"{i} {j} {last} {exponent} {re} {im}")
        lines.append(f"{int(retry)} {int(fallback)} {fails} {exponent} {len(entries)}")
        for index, (diag, row, col, expo, re, im) in enumerate(entries):
            last = int(index == len(entries) - 1)
            lines.append(f"{diag} {row} {col} {last} {expo} {re} {im}")
        records.append({
            "name": name,
            "kind": kind,
            "n": n,
            "target": float(target),
            "retry": retry,
            "fallback": fallback,
            "rdd": [[i, j, rdd[(i, j)][0], rdd[(i, j)][1]] for (i, j) in order],
            "retry_load": int(retry_load),
        })
    (out / "cases.txt").write_text(f"{len(records)}\n" + "\n".join(lines) + "\n")
    (out / "cases.json").write_text(json.dumps(records))
    print(f"{len(records)} cases written to {out}")


if __name__ == "__main__":
    main()
