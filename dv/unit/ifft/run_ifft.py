#!/usr/bin/env python3
# ============================================================================
# run_ifft.py : build and run the inverse FFT unit test
# ============================================================================
"""Generates vectors with the exact model, runs the testbench for both lane
counts with and without output backpressure, and compares the dumped results
with a NumPy float inverse FFT."""

import argparse
import math
import os
import random
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)

import ifft_model  # noqa: E402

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


def build_plan(rng, lanes):
    plan = []
    for is_long, count in ((0, 40), (1, 10), (0, 12), (1, 4)):
        for index in range(count):
            kind = KINDS[index % len(KINDS)]
            beats = (1024 if is_long else 256) // 4
            cut = beats
            if index == count // 2:
                cut = rng.randrange(1, beats)
            plan.append((is_long, cut, kind))
    return plan


def write_vectors(out_dir, plan, rng, lanes):
    inputs = []
    with open(os.path.join(out_dir, "ifft_cfg.txt"), "w") as cfg, open(
        os.path.join(out_dir, "ifft_in.txt"), "w"
    ) as fin, open(os.path.join(out_dir, "ifft_exp.txt"), "w") as fexp:
        cfg.write(f"{len(plan)}\n")
        for is_long, cut, kind in plan:
            size = 1024 if is_long else 256
            cfg.write(f"{is_long} {cut}\n")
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
    for t, (is_long, cut, kind) in enumerate(plan):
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "xform", "ifft"))
    parser.add_argument("--seed", type=int, default=int(os.environ.get("TEST_SEED", "1")))
    parser.add_argument("--lanes", type=int, choices=(1, 2), action="append")
    parser.add_argument("--name", default="ifft")
    parser.add_argument("--asap7", action="store_true", help="use the RAM macro models")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    failed = False
    for lanes in args.lanes or (2, 1):
        rng = random.Random(args.seed * 10 + lanes)
        print(f"lanes {lanes}, seed {args.seed}")
        vec_dir = os.path.join(args.build, f"vec{lanes}")
        os.makedirs(vec_dir, exist_ok=True)
        plan = build_plan(rng, lanes)
        inputs = write_vectors(vec_dir, plan, rng, lanes)
        obj = os.path.join(args.build, f"obj{lanes}")
        cmd = [
            "verilator", "--binary", "--timing", "--assert", "-j", "8",
            "-Wno-fatal", "--x-initial", "unique", "--x-assign", "unique",
            f"-GLanes={lanes}", "--top-module", "tb_lnt_ifft",
            "-I" + os.path.join(ROOT, "rtl"), "--Mdir", obj, "-o", "sim",
        ] + [os.path.join(ROOT, f) for f in RTL] + [os.path.join(HERE, "tb_lnt_ifft.sv")]
        if args.asap7:
            cmd += ["-DLNT_ASAP7"] + [os.path.join(ROOT, "dv", "asap7", f) for f in MACROS]
        subprocess.run(cmd, check=True, stdout=subprocess.DEVNULL)
        for ready in (70, 100):
            run = subprocess.run(
                [os.path.join(obj, "sim"), f"+vectors={vec_dir}", f"+ready_pct={ready}",
                 f"+gap_pct={20 if ready != 100 else 0}", f"+verilator+seed+{args.seed}",
                 "+verilator+rand+reset+2"],
                capture_output=True, text=True,
            )
            print(run.stdout.strip())
            if run.returncode != 0 or f"PASS tb_lnt_ifft lanes={lanes}" not in run.stdout:
                print(run.stderr.strip())
                failed = True
                continue
            worst = float_check(vec_dir, plan, inputs, lanes, ready)
            # Full-scale random and extreme inputs saturate in the twiddle
            # products by design, so only the in-range case has a bound
            if worst.get("gauss", 0) > -50:
                print("float error above -50 dB for in-range inputs")
                failed = True
    if failed:
        print(f"FAIL {args.name}")
        sys.exit(1)
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
