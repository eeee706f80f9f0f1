#!/usr/bin/env python3
# ============================================================================
# run_zc.py : build and run the Zadoff-Chu generator unit test
# ============================================================================
"""Checks the specification formula against the DFT of the sequence for every
root, then runs the generator testbench over every root of both lengths."""

import argparse
import os
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

RTL = ["rtl/lnt_prach_pkg.sv", "rtl/lnt_zc_pkg.sv", "rtl/lnt_zc_table.sv", "rtl/lnt_zc.sv"]

DEFAULT_BUILD_FLAGS = ("--binary", "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique",
                       "--x-assign", "unique")
BUILD_JOBS = 2


def verilator_flags():
    """Flags of the regression when run from it, so coverage builds instrument this unit."""
    flags = shlex.split(os.environ.get("VERILATOR_BUILD_FLAGS", "")) or list(DEFAULT_BUILD_FLAGS)
    # Compile with few jobs, the machine is shared with other builds
    for index, flag in enumerate(flags[:-1]):
        if flag == "-j":
            flags[index + 1] = str(BUILD_JOBS)
    if "-j" not in flags:
        flags += ["-j", str(BUILD_JOBS)]
    return flags


def run_flags(seed):
    flags = shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", ""))
    return flags or [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "xform", "zc"))
    parser.add_argument("--seed", type=int, default=int(os.environ.get("TEST_SEED", "1")))
    parser.add_argument("--name", default="zc")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    dft = subprocess.run([sys.executable, os.path.join(HERE, "check_zc_dft.py")],
                         capture_output=True, text=True)
    print(dft.stdout.strip())
    obj = os.path.join(args.build, "obj")
    build = subprocess.run(
        ["verilator"] + verilator_flags() + ["--top-module", "tb_lnt_zc",
         "-I" + os.path.join(ROOT, "rtl"), "--Mdir", obj, "-o", "sim"]
        + [os.path.join(ROOT, f) for f in RTL] + [os.path.join(HERE, "tb_lnt_zc.sv")],
        capture_output=True, text=True,
    )
    if build.returncode != 0:
        print(build.stderr)
        print(f"FAIL {args.name}")
        sys.exit(1)
    run = subprocess.run([os.path.join(obj, "sim")] + run_flags(args.seed), capture_output=True,
                         text=True)
    print(run.stdout.strip())
    ok = (dft.returncode == 0 and "PASS check_zc_dft" in dft.stdout and run.returncode == 0
          and "PASS tb_lnt_zc" in run.stdout)
    if not ok:
        print(run.stderr.strip())
        print(f"FAIL {args.name}")
        sys.exit(1)
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
