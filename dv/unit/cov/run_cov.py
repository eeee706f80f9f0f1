#!/usr/bin/env python3
# ============================================================================
# run_cov.py : build and run the covariance accumulator unit test
# ============================================================================
"""Generates the cases and runs the testbench for one build."""

import argparse
import os
import pathlib
import shlex
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"
SOURCES = ["lnt_prach_pkg.sv", "lnt_cov_lane.sv", "lnt_cov_read.sv", "lnt_cov.sv"]


def run(cmd, cwd):
    print("+", " ".join(str(c) for c in cmd), flush=True)
    subprocess.run(cmd, cwd=cwd, check=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--streams", type=int, default=16)
    parser.add_argument("--build", default=str(ROOT / "build" / "matrix_a"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default="")
    parser.add_argument("--cases", default=str(ROOT / "dv/tests/cases/cov_cases.txt"))
    args = parser.parse_args()
    build_flags = shlex.split(os.environ.get("VERILATOR_BUILD_FLAGS", "")) or [
        "--binary", "--timing", "--assert", "-Wno-fatal"]
    run_flags = shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", "")) or [
        f"+verilator+seed+{args.seed}"]
    work = pathlib.Path(args.build).resolve() / f"cov_n{args.streams}"
    work.mkdir(parents=True, exist_ok=True)

    run([sys.executable, HERE / "cov_cases.py", "--cases", pathlib.Path(args.cases).resolve(),
         "--out", work, "--streams", str(args.streams)], work)
    run(["verilator"] + build_flags + ["-O2", "--timescale", "1ns/1ps",
         f"-GNumStreams={args.streams}", "-I" + str(RTL), "--top-module", "tb_lnt_cov",
         "-Mdir", work / "obj"] + [RTL / s for s in SOURCES] + [HERE / "tb_lnt_cov.sv"], work)
    run([work / "obj" / "Vtb_lnt_cov", f"+cases={work / 'cases.txt'}"] + run_flags, work)
    if args.name:
        print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
