#!/usr/bin/env python3
# ============================================================================
# run_ifft.py : build and run the inverse FFT unit test
# ============================================================================
"""Generates vectors with the exact model, runs the testbench for the given
lane counts with and without output backpressure, and compares the dumped
results with a NumPy float inverse FFT. The case picks the transform sequence:
mixed sizes and inputs, transforms cut short and padded, input gaps inside
transforms, or isolated transforms whose latency is checked."""

import argparse
import math
import os
import random
import re
import shlex
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)

import ifft_model  # noqa: E402

sys.path.insert(0, os.path.dirname(HERE))
from shared_build import verilate  # noqa: E402

RTL = [
    "rtl/lnt_prach_pkg.sv",
    "rtl/lnt_ifft_pkg.sv",
    "rtl/lnt_fifo.sv",
    "rtl/lnt_ram_1r1w.sv",
    "rtl/lnt_ifft_twiddle.sv",
    "rtl/lnt_ifft_delay.sv",
    "rtl/lnt_ifft_sdf.sv",
    "rtl/lnt_ifft_tail.sv",
    "rtl/lnt_ifft_swap.sv",
    "rtl/lnt_ifft.sv",
]

MACROS = ["fakeregfile_128x64.sv", "fakeregfile_64x64.sv", "fakeregfile_32x46.sv"]

KINDS = ["random", "gauss", "max", "min", "extreme", "tone", "impulse"]

COVERAGE_FLAG = "+verilator+coverage+file+"


def make_input(kind, size, rng):
    top = ifft_model.XF_MAX
    low = ifft_model.XF_MIN
    if kind == "random":
        return [(rng.randint(low, top), rng.randint(low, top)) for _ in range(size)]
    if kind == "gauss":
        return [
            (max(low, min(top, int(rng.gauss(0, 12000)))), max(low, min(top, int(rng.gauss(0, 12000)))))
            for _ in range(size)
        ]
    if kind == "max":
        return [(top, top)] * size
    if kind == "min":
        return [(low, low)] * size
    if kind == "extreme":
        return [(rng.choice((low, top)), rng.choice((low, top))) for _ in range(size)]
    if kind == "tone":
        bin_index = rng.randrange(size)
        return [
            (
                int(round(top * math.cos(2 * math.pi * bin_index * k / size))),
                int(round(top * math.sin(2 * math.pi * bin_index * k / size))),
            )
            for k in range(size)
        ]
    impulse = [(0, 0)] * size
    impulse[rng.randrange(size)] = (rng.choice((low, top)), rng.choice((low, top)))
    return impulse


def build_plan(rng, case):
    """List of (is_long, cut, kind, pause) transforms of one case."""
    plan = []
    if case == "mixed":
        for is_long, count in ((0, 40), (1, 10), (0, 12), (1, 4)):
            beats = (1024 if is_long else 256) // 4
            for index in range(count):
                cut, pause = beats, -1
                if index == count // 2:
                    cut, pause = rng.randrange(1, beats), rng.randrange(0, 5)
                plan.append((is_long, cut, KINDS[index % len(KINDS)], pause))
    elif case == "padded":
        # Every transform but the last ends early, at the edges of the range
        # and in between, and the next first beat starts its padding
        for is_long in (0, 1, 0):
            beats = (1024 if is_long else 256) // 4
            for index, cut in enumerate((1, 2, beats // 2, beats - 1, rng.randrange(3, beats - 1))):
                plan.append((is_long, cut, KINDS[index % len(KINDS)], index % 3))
        plan.append((1, 256, "random", -1))
    elif case == "gaps":
        for is_long, count in ((0, 8), (1, 3), (0, 4)):
            beats = (1024 if is_long else 256) // 4
            for index in range(count):
                plan.append((is_long, beats, KINDS[index % len(KINDS)], -1))
    else:
        # One transform at a time, with the pipeline empty before each
        for is_long in (0, 1, 0, 1):
            beats = (1024 if is_long else 256) // 4
            for kind in ("gauss", "impulse"):
                plan.append((is_long, beats, kind, 1500))
    return plan


def write_vectors(out_dir, plan, rng, lanes):
    inputs = []
    with open(os.path.join(out_dir, "ifft_cfg.txt"), "w") as cfg, open(
        os.path.join(out_dir, "ifft_in.txt"), "w"
    ) as fin, open(os.path.join(out_dir, "ifft_exp.txt"), "w") as fexp:
        cfg.write(f"{len(plan)}\n")
        for is_long, cut, kind, pause in plan:
            size = 1024 if is_long else 256
            cfg.write(f"{is_long} {cut} {pause}\n")
            lanes_in = []
            lanes_out = []
            for _ in range(lanes):
                data = make_input(kind, size, rng)
                sent = data[: 4 * cut] + [(0, 0)] * (size - 4 * cut)
                lanes_in.append(data)
                lanes_out.append(ifft_model.ifft_exact(sent))
            inputs.append([d for d in lanes_in])
            for k in range(size):
                for lane in range(lanes):
                    fin.write("%d %d\n" % lanes_in[lane][k])
                    fexp.write("%d %d\n" % lanes_out[lane][k])
    return inputs


def float_check(out_dir, plan, inputs, lanes, ready):
    results = {}
    path = os.path.join(out_dir, f"ifft_out_{lanes}_{ready}.txt")
    got = {}
    with open(path) as handle:
        for line in handle:
            t, lane, bin_index, re, im = (int(v) for v in line.split())
            got[(t, lane, bin_index)] = complex(re, im)
    for t, (is_long, cut, kind, _) in enumerate(plan):
        size = 1024 if is_long else 256
        if cut != size // 4:
            continue
        for lane in range(lanes):
            ref = np.fft.ifft(np.array([complex(*v) for v in inputs[t][lane]]))
            rtl = np.array([got[(t, lane, n)] for n in range(size)])
            err, power = results.get((size, kind), (0.0, 0.0))
            results[(size, kind)] = (err + np.sum(np.abs(rtl - ref) ** 2), power + np.sum(np.abs(ref) ** 2))
    worst = {}
    for (size, kind), (err, power) in sorted(results.items()):
        db = 10 * math.log10(max(err, 1e-30) / power)
        print(f"  N={size:5d} {kind:8s} error {db:7.1f} dB")
        worst[kind] = max(worst.get(kind, -1e9), db)
    return worst


# Stimulus per case: (output ready percent, input gap percent) of each run
RUNS = {
    "mixed": ((70, 20), (100, 0)),
    "padded": ((100, 0), (70, 20)),
    "gaps": ((100, 100), (70, 100)),
    "latency": ((100, 0),),
}

# Transform latency of section 8 of the interface specification
LATENCY_LIMIT = {256: 129, 1024: 469}


def build_flags():
    """Flags of dv/run_tests.py, with a small build job count."""
    flags = shlex.split(os.environ.get("VERILATOR_BUILD_FLAGS", "")) or [
        "--binary", "--timing", "--assert", "-Wno-fatal",
        "--x-initial", "unique", "--x-assign", "unique",
    ]
    kept = []
    skip = False
    for flag in flags:
        if skip:
            skip = False
        elif flag == "-j":
            skip = True
        else:
            kept.append(flag)
    return kept + ["-j", "2"]


def run_flags(seed):
    """Run flags of dv/run_tests.py and the coverage file they name, if any."""
    flags = shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", "")) or [
        f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
    ]
    coverage = None
    kept = []
    for flag in flags:
        if flag.startswith(COVERAGE_FLAG):
            coverage = flag[len(COVERAGE_FLAG):]
        else:
            kept.append(flag)
    return kept, coverage


def check_counts(case, output, plan):
    """The directed cases must reach the event they are written for."""
    match = re.search(r"padded transforms (\d+), input gap cycles (\d+)", output)
    if not match:
        print("event counts missing from the simulation output")
        return False
    padded, gaps = int(match[1]), int(match[2])
    if case == "padded":
        expected = sum(1 for is_long, cut, _, _ in plan if cut != (1024 if is_long else 256) // 4)
        if padded != expected:
            print(f"{padded} padded transforms, expected {expected}")
            return False
    if case == "gaps" and gaps == 0:
        print("no input gap inside a transform")
        return False
    return True


def check_latency(output):
    found = re.findall(r"latency N=(\d+) last input to last output min (\d+) max (\d+)", output)
    if sorted(int(size) for size, _, _ in found) != [256, 1024]:
        print("latency of both sizes missing from the simulation output")
        return False
    ok = True
    for size, low, high in found:
        size, low, high = int(size), int(low), int(high)
        if low != high:
            print(f"N={size}: latency varies from {low} to {high} cycles")
            ok = False
        if high > LATENCY_LIMIT[size]:
            print(f"N={size}: latency {high} cycles above {LATENCY_LIMIT[size]}")
            ok = False
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "xform", "ifft"))
    parser.add_argument("--seed", type=int, default=int(os.environ.get("TEST_SEED", "1")))
    parser.add_argument("--lanes", type=int, choices=(1, 2), action="append")
    parser.add_argument("--case", choices=tuple(RUNS), default="mixed")
    parser.add_argument("--name", default="ifft")
    parser.add_argument("--asap7", action="store_true", help="use the RAM macro models")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    sim_flags, coverage = run_flags(args.seed)
    parts = []
    failed = False
    for lanes in args.lanes or (2, 1):
        rng = random.Random(args.seed * 10 + lanes)
        print(f"lanes {lanes}, seed {args.seed}, case {args.case}")
        vec_dir = os.path.join(build, f"vec{lanes}")
        os.makedirs(vec_dir, exist_ok=True)
        plan = build_plan(rng, args.case)
        inputs = write_vectors(vec_dir, plan, rng, lanes)
        cmd = ["verilator"] + build_flags() + [
            f"-GLanes={lanes}", "--top-module", "tb_lnt_ifft",
            "-I" + os.path.join(ROOT, "rtl"), "-o", "sim",
        ] + [os.path.join(ROOT, f) for f in RTL] + [os.path.join(HERE, "tb_lnt_ifft.sv")]
        if args.asap7:
            cmd += ["-DLNT_ASAP7"] + [os.path.join(ROOT, "dv", "asap7", f) for f in MACROS]
        obj, built = verilate(cmd, os.path.join(build, f"obj{lanes}"), cwd=ROOT,
                              capture_output=True, text=True)
        if built.returncode != 0:
            print(built.stdout.strip())
            print(built.stderr.strip())
            print(f"FAIL {args.name}")
            sys.exit(1)
        for ready, gap in RUNS[args.case]:
            extra = []
            if coverage:
                part = os.path.join(build, f"coverage_{lanes}_{ready}.dat")
                extra = [COVERAGE_FLAG + part]
                parts.append(part)
            run = subprocess.run(
                [os.path.join(obj, "sim"), f"+vectors={vec_dir}", f"+ready_pct={ready}",
                 f"+gap_pct={gap}"] + sim_flags + extra,
                cwd=ROOT, capture_output=True, text=True,
            )
            print(run.stdout.strip())
            if run.returncode != 0 or f"PASS tb_lnt_ifft lanes={lanes}" not in run.stdout:
                print(run.stderr.strip())
                failed = True
                continue
            if not check_counts(args.case, run.stdout, plan):
                failed = True
            if args.case == "latency" and not check_latency(run.stdout):
                failed = True
            worst = float_check(vec_dir, plan, inputs, lanes, ready)
            # Full-scale random and extreme inputs saturate in the twiddle
            # products by design, so only the in-range case has a bound
            if worst.get("gauss", -1e9) > -50:
                print("float error above -50 dB for in-range inputs")
                failed = True
    # One coverage file per test, as dv/coverage.py expects
    if coverage and parts:
        merged = subprocess.run(["verilator_coverage", "--write", coverage] + parts,
                                capture_output=True, text=True)
        if merged.returncode != 0:
            print(merged.stderr.strip())
            failed = True
    if failed:
        print(f"FAIL {args.name}")
        sys.exit(1)
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
