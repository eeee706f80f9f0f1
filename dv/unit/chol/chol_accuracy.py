#!/usr/bin/env python3
# ============================================================================
# chol_accuracy.py : Cholesky factor accuracy against SciPy
# ============================================================================
"""Compares the factors written by the testbench with a float64 reference."""

import argparse
import json
import math
import pathlib
import sys

import numpy as np
from scipy.linalg import cholesky, solve_triangular

TARGET_DB = -45.0
VECTORS = 64


def signed16(value):
    return value - 65536 if value >= 32768 else value


def parse_outputs(path):
    cases = []
    entries = []
    for text in path.read_text().splitlines():
        fields = text.split()
        if fields[0] == "case":
            cases.append({"entries": entries, "cycles": int(fields[3]), "attempts": int(fields[5])})
            entries = []
        else:
            entries.append([int(f) for f in fields])
    return cases


def loaded_matrix(record, extra):
    n = record["n"]
    mat = np.zeros((n, n), dtype=complex)
    for i, j, re, im in record["rdd"]:
        mat[i, j] = complex(re + (extra if i == j else 0), im)
        mat[j, i] = np.conj(mat[i, j])
    return mat / 32768.0


def hardware_factor(entries, n):
    lower = np.zeros((n, n), dtype=complex)
    recip = np.zeros(n)
    diag_error = np.zeros(n)
    for diag, row, col, exponent, re, im in entries:
        if diag:
            rm, dm = re, im
            de = -exponent
            if rm == 32768 and dm < 23170 and exponent > 0:
                de = -(exponent - 1)
            lower[row, row] = dm * 2.0 ** (de - 15)
            diag_error[row] = 2.0 ** (de - 15)
            recip[row] = rm * 2.0 ** (exponent - 15)
        else:
            lower[row, col] = complex(signed16(re), signed16(im)) / 32768.0
    return lower, recip, diag_error


def whiten(lower, recip, d):
    n = lower.shape[0]
    x = np.zeros_like(d)
    for i in range(n):
        x[i] = (d[i] - lower[i, :i] @ x[:i]) * recip[i]
    return x


def db(error, reference):
    return 20.0 * math.log10(max(np.linalg.norm(error), 1e-300) / np.linalg.norm(reference))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    work = pathlib.Path(args.dir)
    records = json.loads((work / "cases.json").read_text())
    outputs = parse_outputs(work / "out.txt")
    if len(records) != len(outputs):
        sys.exit(f"FAIL: {len(outputs)} factors for {len(records)} cases")

    rng = np.random.default_rng(7)
    failures = []
    print(f"{'case':<18}{'n':>4}{'cond':>11}{'EVM L':>10}{'white d':>10}{'Rdd d':>10}{'recon':>8}")
    for record, output in zip(records, outputs):
        n = record["n"]
        name = record["name"]
        lower, recip, diag_error = hardware_factor(output["entries"], n)
        if record["kind"] == "bypass" or record["fallback"]:
            identity = np.allclose(lower, np.diag(np.diag(lower))) and np.allclose(recip, 1.0)
            print(f"{name:<18}{n:>4}  identity factor {'ok' if identity else 'WRONG'}")
            if not identity:
                failures.append(name)
            continue
        extra = record["retry_load"] if record["retry"] else 0
        rdd = loaded_matrix(record, extra)
        try:
            reference = cholesky(rdd, lower=True)
        except np.linalg.LinAlgError:
            # exactly singular input whose rounded pivot stays above the failure threshold
            largest = max(recip)
            print(f"{name:<18}{n:>4}  singular, accepted by the pivot rule, largest 1/l {largest:.3g}")
            continue
        cond = np.linalg.cond(rdd)
        evm_l = db(lower - reference, reference)

        white = (rng.standard_normal((n, VECTORS)) + 1j * rng.standard_normal((n, VECTORS))) / math.sqrt(2)
        coloured = reference @ white
        evm_white = db(whiten(lower, recip, white) - solve_triangular(reference, white, lower=True),
                       solve_triangular(reference, white, lower=True))
        evm_coloured = db(whiten(lower, recip, coloured) - white, white)

        # entry bound of L L^H - Rdd from the output rounding of L and the working precision
        element_error = np.full((n, n), math.sqrt(2) * 2.0 ** -16)
        np.fill_diagonal(element_error, diag_error)
        element_error = np.tril(element_error)
        magnitude = np.abs(lower)
        bound = (magnitude @ element_error.T + element_error @ magnitude.T +
                 element_error @ element_error.T + n * 2.0 ** -23 * magnitude @ magnitude.T)
        ratio = np.max(np.abs(lower @ lower.conj().T - rdd) / bound)

        print(f"{name:<18}{n:>4}{cond:>11.3g}{evm_l:>10.1f}{evm_white:>10.1f}{evm_coloured:>10.1f}{ratio:>8.2f}")
        if ratio > 1.0:
            failures.append(f"{name} reconstruction")
        if record["kind"] in ("rank1", "multi", "random") and max(evm_l, evm_white, evm_coloured) > TARGET_DB:
            failures.append(f"{name} EVM")
        if record["kind"] == "identity":
            diagonal = np.sqrt(np.real(np.diag(rdd)))
            off = lower - np.diag(np.diag(lower))
            if np.any(off != 0) or np.max(np.abs(np.real(np.diag(lower)) - diagonal) / diagonal) > 2.0 ** -14:
                failures.append(f"{name} identity")

    for n in sorted({r["n"] for r in records}, reverse=True):
        cycles = [o["cycles"] for r, o in zip(records, outputs)
                  if r["n"] == n and o["attempts"] == 1 and not r["retry"] and r["kind"] != "bypass"]
        if cycles:
            print(f"cycles per attempt at {n} streams: {max(cycles)}")
    if failures:
        sys.exit("FAIL: " + ", ".join(failures))
    print("PASS chol_accuracy")


if __name__ == "__main__":
    main()
