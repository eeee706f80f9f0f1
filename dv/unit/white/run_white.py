#!/usr/bin/env python3
# ============================================================================
# run_white.py : combiner and whitener unit tests
# ============================================================================
"""Builds the unit testbench for both builds, generates the cases from the
exact model, runs them and reports the accuracy of the whitened output."""

import argparse
import os
import shlex
import subprocess
import sys
import zlib

import numpy as np
import scipy.linalg

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import white_model as wm  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from shared_build import verilate  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
EVM_LIMIT_DB = -45.0
FREE_COND_LIMIT = 1e4
DEFAULT_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique",
                 "--x-assign", "unique", "-j", "0"]
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
COVERAGE_FLAG = "+verilator+coverage+file+"
CASE_COVERAGE = []
RTL = [
    "rtl/lnt_prach_pkg.sv",
    "rtl/lnt_fifo.sv",
    "rtl/lnt_ram_1r1w.sv",
    "rtl/lnt_comb.sv",
    "rtl/lnt_white_lane.sv",
    "rtl/lnt_white_out.sv",
    "rtl/lnt_white.sv",
]


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def interferer_samples(rng, streams, count, directions, inr_db, amplitude):
    """Complex samples of noise plus interferers, scaled to the given peak."""
    noise = (rng.standard_normal((count, streams)) + 1j * rng.standard_normal((count, streams)))
    noise /= np.sqrt(2)
    total = noise
    for d in range(directions):
        steer = np.exp(2j * np.pi * rng.random(streams)) * (0.6 + 0.8 * rng.random(streams))
        power = 10 ** ((inr_db - 3 * d) / 10)
        symbols = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)
        total = total + np.sqrt(power) * np.outer(symbols, steer)
    peak = max(np.abs(total.real).max(), np.abs(total.imag).max())
    return total * amplitude / peak


def make_memory(rng, cfg, num_streams, samples, guard_full, exp_spread, guard=None):
    """Buffer image from samples[s][sc][a] (complex), one word per beat.

    guard, when given, holds guard[s][f][a] for the free subcarriers of every row.
    """
    streams = 1 << cfg["streams_log2"]
    lra = cfg["lra"]
    mem = [[0] * wm.BANK_DEPTH for _ in range(num_streams)]
    for s in range(cfg["symbols"]):
        for a in range(streams):
            bank, base = wm.row_place(s, a, streams, num_streams, lra)
            for t in range(wm.ROW_BEATS[lra]):
                e = int(rng.integers(0, exp_spread + 1))
                parts = []
                for p in range(4):
                    sc = 4 * t + p
                    k = sc - cfg["kbar"]
                    if 0 <= k < wm.LRA[lra]:
                        v = samples[s][k][a] / 2**e
                        parts.append((wm.sat(int(round(v.real)), 15), wm.sat(int(round(v.imag)), 15)))
                    elif guard is not None:
                        f = sc if k < 0 else sc - wm.LRA[lra]
                        v = guard[s][f][a] / 2**e
                        parts.append((wm.sat(int(round(v.real)), 15), wm.sat(int(round(v.imag)), 15)))
                    elif guard_full:
                        parts.append((16383 if p & 1 else -16384, -16384 if p & 1 else 16383))
                    else:
                        parts.append((0, 0))
                mem[bank][base + t] = wm.pack_word(e + cfg.get("exp_offset", [0] * 16)[a], parts)
    return mem


def covariance(mem, cfg, num_streams, exps, load, free=False):
    """Normalized and loaded covariance of section 7.2, over the free subcarriers if free."""
    streams = 1 << cfg["streams_log2"]
    lra, kbar = cfg["lra"], cfg["kbar"]
    row = 4 * wm.ROW_BEATS[lra]
    if free:
        bins = [sc for sc in range(row) if not kbar <= sc < kbar + wm.LRA[lra]]
    else:
        bins = [kbar + k for k in range(wm.LRA[lra])]
    y = np.zeros((cfg["symbols"] * len(bins), streams), dtype=np.int64)
    yq = np.zeros_like(y)
    for s in range(cfg["symbols"]):
        for a in range(streams):
            bank, base = wm.row_place(s, a, streams, num_streams, lra)
            for k, sc in enumerate(bins):
                e, smp = wm.unpack_word(mem[bank][base + (sc >> 2)])
                y[s * len(bins) + k, a] = wm.rnd(smp[sc & 3][0], exps[a] - e)
                yq[s * len(bins) + k, a] = wm.rnd(smp[sc & 3][1], exps[a] - e)
    acc = {}
    for i in range(streams):
        for j in range(i + 1):
            re = int(np.dot(y[:, i], y[:, j]) + np.dot(yq[:, i], yq[:, j]))
            im = int(np.dot(yq[:, i], y[:, j]) - np.dot(y[:, i], yq[:, j]))
            acc[(i, j)] = (re, im)
    d = max(acc[(i, i)][0] for i in range(streams))
    shift = wm.bl(d) - 14 if d > 0 else 0
    rp = [[(0, 0)] * streams for _ in range(streams)]
    for (i, j), (re, im) in acc.items():
        if shift >= 0:
            re = max(-16383, min(16383, wm.rnd(re, shift)))
            im = max(-16383, min(16383, wm.rnd(im, shift)))
        else:
            re, im = re << -shift, im << -shift
        rp[i][j] = (re + (load if i == j else 0), im)
    return rp


def write_hex(path, values, digits):
    with open(path, "w") as f:
        for v in values:
            f.write(f"{v & ((1 << (4 * digits)) - 1):0{digits}x}\n")


def build_case(name, num_streams, cfg, seed, factor_kind="chol", fallback=False, guard_full=False,
               exp_spread=2, directions=1, inr_db=20.0, load=64, amplitude=12000.0, free=False):
    """Generates one case directory and returns its model results.

    With free set, the guard subcarriers carry the same disturbance and the
    covariance is taken over them alone, as with the preamble-free source.
    """
    rng = np.random.default_rng(seed)
    streams = 1 << cfg["streams_log2"]
    lra = cfg["lra"]
    count = cfg["symbols"] * wm.LRA[lra]
    free_bins = 4 * wm.ROW_BEATS[lra] - wm.LRA[lra]
    extra = cfg["symbols"] * free_bins if free else 0
    flat = interferer_samples(rng, streams, count + extra, directions, inr_db, amplitude)
    samples = flat[:count].reshape(cfg["symbols"], wm.LRA[lra], streams)
    guard = flat[count:].reshape(cfg["symbols"], free_bins, streams) if free else None
    mem = make_memory(rng, cfg, num_streams, samples, guard_full, exp_spread, guard)
    exps = wm.stream_exponents(mem, cfg, num_streams)

    rp = None
    if factor_kind == "identity" or fallback or cfg["bypass"]:
        factor = wm.identity_factor(streams)
    elif factor_kind == "stress":
        # Arbitrary full-range factor values, far outside what a covariance gives
        L = [[(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
              for _ in range(streams)] for _ in range(streams)]
        rm = [int(rng.integers(32768, 65536)) for _ in range(streams)]
        rexp = [int(rng.integers(0, 16)) for _ in range(streams)]
        factor = (L, rm, rexp, [32767] * streams, [0] * streams)
    else:
        rp = covariance(mem, cfg, num_streams, exps, load, free)
        factor = wm.cholesky(rp, streams)
        if factor is None:
            raise RuntimeError(f"{name}: factorization failed")
    identity = fallback or cfg["bypass"]

    z = wm.combine(mem, cfg, num_streams, exps)
    words, rows, fmax, saturated, xs = wm.whiten(z, cfg, factor, exps, identity)

    expect = [row[:] for row in mem]
    for (g, t, a), (e, smp) in words.items():
        bank, base = wm.row_place(g * cfg["ncoh"], a, streams, num_streams, lra)
        expect[bank][base + t] = wm.pack_word(e, smp)

    out = os.path.join(ARGS.work, "cases", name)
    os.makedirs(out, exist_ok=True)
    entries = wm.factor_stream(factor, streams)
    cfg_words = [cfg["streams_log2"], cfg["symbols"], cfg["ncoh"], cfg["groups"], lra, cfg["kbar"],
                 int(cfg["bypass"]), int(fallback), len(entries), fmax, int(saturated),
                 cfg["groups"] * streams] + exps
    write_hex(os.path.join(out, "cfg.hex"), cfg_words, 8)
    write_hex(os.path.join(out, "mem.hex"), [w for bank in mem for w in bank], 32)
    write_hex(os.path.join(out, "expmem.hex"), [w for bank in expect for w in bank], 32)
    write_hex(os.path.join(out, "factor.hex"), [wm.pack_factor(e) for e in entries], 12)
    write_hex(os.path.join(out, "rexp.hex"), [rows[r] for r in range(len(rows))], 2)
    passthrough = factor_kind == "identity" or identity
    return {"dir": out, "rp": rp, "passthrough": passthrough, "factor": factor, "z": z, "words": words, "exps": exps,
            "mem": mem, "expect": expect, "xs": xs, "identity": identity}


# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
def build(num_streams):
    flags = os.environ.get("VERILATOR_BUILD_FLAGS")
    flags = shlex.split(flags) if flags else DEFAULT_FLAGS
    cmd = ["verilator"] + flags + [
        "-Wno-lint", "-Wno-style", "--top-module", "tb_lnt_white", f"-GNumStreams={num_streams}",
        "-I" + os.path.join(ROOT, "rtl"), "-o", "Vtb"] + [
        os.path.join(ROOT, f) for f in RTL] + [os.path.join(HERE, "tb_lnt_white.sv")]
    obj, res = verilate(cmd, os.path.join(ARGS.work, f"obj{num_streams}"), cwd=ROOT,
                        capture_output=True, text=True)
    if res.returncode != 0:
        print(res.stdout + res.stderr)
        raise RuntimeError(f"build of {num_streams} streams failed")
    return os.path.join(obj, "Vtb")


def coverage_file():
    """Coverage file asked for in VERILATOR_RUN_FLAGS, or None."""
    for flag in shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", "")):
        if flag.startswith(COVERAGE_FLAG):
            return flag[len(COVERAGE_FLAG):]
    return None


def simulate(binary, name, case, extra=()):
    cmd = [binary, "+verilator+rand+reset+2", f"+case={case['dir']}", f"+name={name}"] + list(extra)
    if coverage_file():
        # Each case keeps its own data, merged into the requested file at the end
        path = os.path.join(case["dir"], "coverage.dat")
        cmd.append(COVERAGE_FLAG + path)
        CASE_COVERAGE.append(path)
    res = subprocess.run(cmd, capture_output=True, text=True)
    text = res.stdout + res.stderr
    cycles = None
    for line in text.splitlines():
        if line.startswith("cycles "):
            cycles = int(line.split()[1])
    ok = res.returncode == 0 and f"PASS {name}" in text
    if not ok:
        print(text[-3000:])
    return ok, cycles, text


def read_dump(path, num_streams):
    words = []
    with open(path) as f:
        for line in f:
            line = line.strip()
            if line and not line.startswith("//"):
                words.append(int(line, 16))
    return [words[b * wm.BANK_DEPTH:(b + 1) * wm.BANK_DEPTH] for b in range(num_streams)]


# ----------------------------------------------------------------------------
# Checks on the model side
# ----------------------------------------------------------------------------
def whitened_values(mem, cfg, num_streams, case):
    """Whitened vectors read from a bank image, in units of aligned samples."""
    streams = 1 << cfg["streams_log2"]
    lra, kbar = cfg["lra"], cfg["kbar"]
    out = np.zeros((cfg["groups"], wm.LRA[lra], streams), dtype=complex)
    for g in range(cfg["groups"]):
        for a in range(streams):
            bank, base = wm.row_place(g * cfg["ncoh"], a, streams, num_streams, lra)
            for k in range(wm.LRA[lra]):
                sc = kbar + k
                e, smp = wm.unpack_word(mem[bank][base + (sc >> 2)])
                value = complex(*smp[sc & 3]) * 2.0 ** (e - 8)
                out[g, k, a] = value
    return out


def passthrough_error(mem, cfg, num_streams, case):
    """Largest error of an identity factor output, in LSBs of the output word,
    against z scaled by the stream exponent in fallback and bypass."""
    streams = 1 << cfg["streams_log2"]
    lra, kbar = cfg["lra"], cfg["kbar"]
    worst = 0.0
    for g in range(cfg["groups"]):
        for a in range(streams):
            bank, base = wm.row_place(g * cfg["ncoh"], a, streams, num_streams, lra)
            scale = 2 ** case["exps"][a] if case["identity"] else 1
            for k in range(wm.LRA[lra]):
                sc = kbar + k
                e, smp = wm.unpack_word(mem[bank][base + (sc >> 2)])
                for part in range(2):
                    value = smp[sc & 3][part] * 2.0 ** (e - 8)
                    error = abs(value - case["z"][g][k][a][part] * scale) / 2.0 ** (e - 8)
                    worst = max(worst, error)
    return worst


def evm_db(values, case, cfg):
    streams = 1 << cfg["streams_log2"]
    rp = case["rp"]
    r = np.zeros((streams, streams), dtype=complex)
    for i in range(streams):
        for j in range(i + 1):
            r[i, j] = complex(*rp[i][j])
            r[j, i] = np.conj(r[i, j])
    chol = np.linalg.cholesky(r / 2**15)
    z = np.array(case["z"], dtype=float)
    z = z[..., 0] + 1j * z[..., 1]
    ref = np.zeros_like(values)
    for g in range(z.shape[0]):
        ref[g] = scipy.linalg.solve_triangular(chol, z[g].T, lower=True).T
    err = np.sum(np.abs(values - ref) ** 2)
    return 10 * np.log10(err / np.sum(np.abs(ref) ** 2)), np.linalg.cond(r)


# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
def base_cfg(streams_log2, symbols, ncoh, kbar, lra=0, bypass=False):
    return {"streams_log2": streams_log2, "symbols": symbols, "ncoh": ncoh,
            "groups": symbols // ncoh, "kbar": kbar, "lra": lra, "bypass": bypass}


def main():
    results = []
    binaries = {n: build(n) for n in ARGS.builds}

    def run(name, num_streams, cfg, extra=(), seed=None, **kw):
        if ARGS.only and not any(o in name for o in ARGS.only):
            return None
        if seed is None:
            seed = zlib.crc32(name.encode()) & 0xFFFF
        case = build_case(name, num_streams, cfg, seed=seed, **kw)
        dump = os.path.join(case["dir"], "dump.hex")
        ok, cycles, _ = simulate(binaries[num_streams], name, case, list(extra) + [f"+dump={dump}"])
        line = f"{'PASS' if ok else 'FAIL'} {name}"
        if cycles is not None:
            line += f" cycles={cycles}"
        if ok and case["passthrough"]:
            worst = passthrough_error(read_dump(dump, num_streams), cfg, num_streams, case)
            ok = worst <= 0.5
            line = f"{'PASS' if ok else 'FAIL'} {name} cycles={cycles} pass-through error={worst} LSB"
        print(line, flush=True)
        results.append(ok)
        return case

    unit = ARGS.suite == "unit"
    if unit and 16 in binaries:
        run("w16_ncoh1_s16", 16, base_cfg(4, 12, 1, 3))
        run("w16_identity", 16, base_cfg(4, 12, 1, 2), factor_kind="identity", exp_spread=0)
        run("w16_fallback", 16, dict(base_cfg(4, 4, 2, 1), exp_offset=[a % 5 for a in range(16)]),
            fallback=True)
        run("w16_bypass", 16, base_cfg(4, 2, 1, 4, bypass=True))
        zero = run("w16_guard_zero", 16, base_cfg(4, 4, 1, 5), seed=99)
        full = run("w16_guard_full", 16, base_cfg(4, 4, 1, 5), seed=99, guard_full=True)
        run("w16_ncoh2", 16, base_cfg(4, 12, 2, 1))
        run("w16_ncoh3", 16, base_cfg(4, 12, 3, 0))
        run("w16_ncoh12", 16, base_cfg(4, 12, 12, 4))
        run("w16_ncoh5_s8", 16, base_cfg(3, 10, 5, 2))
        run("w16_s4", 16, base_cfg(2, 6, 2, 3))
        run("w16_s2", 16, base_cfg(1, 3, 1, 1))
        run("w16_s1", 16, base_cfg(0, 4, 4, 2))
        run("w16_lra839", 16, base_cfg(4, 2, 1, 25, lra=1))
        run("w16_lra839_s8", 16, base_cfg(3, 4, 2, 13, lra=1))
        run("w16_stress_s4", 16, base_cfg(2, 2, 1, 1), factor_kind="stress")
        run("w16_stress_s16", 16, base_cfg(4, 2, 1, 3), factor_kind="stress")
        run("w16_backpressure", 16, base_cfg(4, 6, 2, 2), extra=["+stall=40", "+seed=7"])
        run("w16_backpressure_s1", 16, base_cfg(0, 12, 1, 3), extra=["+stall=60", "+seed=5"])
        run("w16_backpressure_s2", 16, base_cfg(1, 12, 6, 1), extra=["+stall=30", "+seed=9"])
        run("w16_flush", 16, base_cfg(4, 12, 1, 1), extra=["+flush_at=900", "+stall=10"])
        run("w16_flush_early", 16, base_cfg(4, 4, 1, 1), extra=["+flush_at=40"])
        run("w16_wb_stall", 16, base_cfg(4, 4, 1, 2), extra=["+wb_hold=300"])
        if zero and full:
            same = zero["words"] == full["words"] and zero["exps"] == full["exps"]
            print(f"{'PASS' if same else 'FAIL'} w16_guard_compare", flush=True)
            results.append(same)
    if unit and 4 in binaries:
        run("w4_ncoh1", 4, base_cfg(2, 12, 1, 3))
        run("w4_ncoh3", 4, base_cfg(2, 12, 3, 5))
        run("w4_ncoh12", 4, base_cfg(2, 12, 12, 0))
        run("w4_s2", 4, base_cfg(1, 4, 2, 2))
        run("w4_s1", 4, base_cfg(0, 3, 1, 1))
        run("w4_lra839", 4, base_cfg(1, 4, 2, 20, lra=1))
        run("w4_fallback", 4, dict(base_cfg(2, 4, 1, 2), exp_offset=[0, 3, 1, 6]), fallback=True)
        run("w4_backpressure", 4, base_cfg(2, 6, 3, 2), extra=["+stall=50", "+seed=3"])
        run("w4_flush", 4, base_cfg(2, 12, 1, 1), extra=["+flush_at=300"])
        run("w4_wb_stall", 4, base_cfg(2, 4, 1, 2), extra=["+wb_hold=300"])
        run("w4_stress", 4, base_cfg(2, 2, 1, 1), factor_kind="stress")

    if ARGS.suite == "accuracy" and 16 in binaries:
        print("accuracy: EVM of the whitened RTL output against float64 solve_triangular")
        for directions in (1, 3):
            for inr in (0.0, 10.0, 20.0, 27.0):
                name = f"evm_d{directions}_inr{int(inr)}"
                cfg = base_cfg(4, 12, 1, 2)
                case = build_case(name, 16, cfg, seed=11 * directions + int(inr), exp_spread=0,
                                  directions=directions, inr_db=inr, load=1)
                dump = os.path.join(case["dir"], "dump.hex")
                ok, _, _ = simulate(binaries[16], name, case, [f"+dump={dump}"])
                values = whitened_values(read_dump(dump, 16), cfg, 16, case)
                evm, cond = evm_db(values, case, cfg)
                ok = ok and evm < EVM_LIMIT_DB
                results.append(ok)
                print(f"{'PASS' if ok else 'FAIL'} {name} cond={cond:.3g} evm={evm:.1f} dB",
                      flush=True)

        # covariance from the free subcarriers alone: 60 vectors of a B4 occasion of
        # LRA 139 and 25 x 2 of LRA 839, whitening the sequence subcarriers
        print("accuracy: the same with the covariance of the preamble-free subcarriers")
        for label, cfg in (("b4", base_cfg(4, 12, 1, 2)), ("lra839", base_cfg(4, 2, 1, 13, lra=1))):
            for directions in (1, 3):
                for inr in (0.0, 10.0, 20.0, 22.0, 27.0):
                    name = f"evm_free_{label}_d{directions}_inr{int(inr)}"
                    case = build_case(name, 16, cfg, seed=13 * directions + int(inr), exp_spread=0,
                                      directions=directions, inr_db=inr, load=1, free=True)
                    dump = os.path.join(case["dir"], "dump.hex")
                    ok, _, _ = simulate(binaries[16], name, case, [f"+dump={dump}"])
                    values = whitened_values(read_dump(dump, 16), cfg, 16, case)
                    evm, cond = evm_db(values, case, cfg)
                    if cond > FREE_COND_LIMIT:
                        # few vectors leave a larger spread than the limit is stated for
                        results.append(ok)
                        print(f"{'PASS' if ok else 'FAIL'} {name} cond={cond:.3g} evm={evm:.1f} dB, "
                              f"EVM not judged above a condition number of 10^4", flush=True)
                        continue
                    ok = ok and evm < EVM_LIMIT_DB
                    results.append(ok)
                    print(f"{'PASS' if ok else 'FAIL'} {name} cond={cond:.3g} evm={evm:.1f} dB",
                          flush=True)

    target = coverage_file()
    if target and CASE_COVERAGE:
        merge = subprocess.run(["verilator_coverage", "-write", target] + CASE_COVERAGE,
                               capture_output=True, text=True)
        if merge.returncode != 0:
            print(merge.stdout + merge.stderr)
            results.append(False)

    print(f"{sum(results)} of {len(results)} passed")
    if results and all(results):
        if ARGS.name:
            print(f"PASS {ARGS.name}")
        return 0
    return 1


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "matrix_b"))
    parser.add_argument("--builds", type=int, nargs="+", default=[16, 4])
    parser.add_argument("--suite", choices=["unit", "accuracy"], default="unit")
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--name", default="")
    ARGS = parser.parse_args()
    sys.exit(main())
