#!/usr/bin/env python3
# ============================================================================
# run_chol.py : build and run the Cholesky engine unit test
# ============================================================================
"""Generates the cases, runs the testbench for one build and checks accuracy."""

import argparse
import os
import pathlib
import shlex
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"
SOURCES = [
    "lnt_prach_pkg.sv",
    "lnt_ram_1r1w.sv",
    "lnt_fifo.sv",
    "lnt_chol_rsqrt_table.sv",
    "lnt_chol_rsqrt.sv",
    "lnt_chol_mac.sv",
    "lnt_chol_column.sv",
    "lnt_chol_stream.sv",
    "lnt_chol.sv",
]


def run(cmd, cwd):
    print("+", " ".join(str(c) for c in cmd), flush=True)
    subprocess.run(cmd, cwd=cwd, check=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--streams", type=int, default=16)
    parser.add_argument("--build", default=str(ROOT / "build" / "matrix_a"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default="")
    args = parser.parse_args()
    build_flags = shlex.split(os.environ.get("VERILATOR_BUILD_FLAGS", "")) or [
        "--binary", "--timing", "--assert", "-Wno-fatal"]
    run_flags = shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", "")) or [
        f"+verilator+seed+{args.seed}"]
    work = pathlib.Path(args.build).resolve() / f"chol_n{args.streams}"
    work.mkdir(parents=True, exist_ok=True)

    run([sys.executable, HERE / "chol_cases.py", "--cases", ROOT / "dv/tests/cases/chol_cases.txt",
         "--out", work, "--streams", str(args.streams)], work)
    run(["verilator"] + build_flags + ["-O2", "--timescale", "1ns/1ps",
         f"-GNumStreams={args.streams}", "-I" + str(RTL), "--top-module", "tb_lnt_chol",
         "-Mdir", work / "obj"] + [RTL / s for s in SOURCES] + [HERE / "tb_lnt_chol.sv"], work)
    run([work / "obj" / "Vtb_lnt_chol", f"+cases={work / 'cases.txt'}", f"+out={work / 'out.txt'}"]
        + run_flags, work)
    run([sys.executable, HERE / "chol_accuracy.py", "--dir", work], work)
    if args.name:
        print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
