#!/usr/bin/env python3
# ============================================================================
# run_corr.py : build and run the correlator unit test
# ============================================================================
"""Runs the correlator testbench for one build (16 or 4 streams)."""

import argparse
import os
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

RTL = [
    "rtl/lnt_prach_pkg.sv",
    "rtl/lnt_zc_pkg.sv",
    "rtl/lnt_fifo.sv",
    "rtl/lnt_zc_table.sv",
    "rtl/lnt_zc.sv",
    "rtl/lnt_corr.sv",
]

IFFT = [
    "rtl/lnt_ifft_pkg.sv",
    "rtl/lnt_ram_1r1w.sv",
    "rtl/lnt_ifft_twiddle.sv",
    "rtl/lnt_ifft_delay.sv",
    "rtl/lnt_ifft_sdf.sv",
    "rtl/lnt_ifft_tail.sv",
    "rtl/lnt_ifft_swap.sv",
    "rtl/lnt_ifft.sv",
]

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
    parser.add_argument("--streams", type=int, choices=(4, 16), default=16)
    parser.add_argument("--build", default=None)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("TEST_SEED", "1")))
    parser.add_argument("--name", default="corr")
    parser.add_argument("--with-ifft", action="store_true", help="check through the inverse FFT")
    args = parser.parse_args()
    tag = f"{args.streams}{'_ifft' if args.with_ifft else ''}"
    build_dir = args.build or os.path.join(ROOT, "build", "xform", "corr", tag)
    # The testbench names the inverse FFT in both modes
    sources = RTL + IFFT
    os.makedirs(build_dir, exist_ok=True)

    obj = os.path.join(build_dir, "obj")
    build = subprocess.run(
        ["verilator"] + verilator_flags() + [f"-GNumStreams={args.streams}",
         f"-GWithIfft={1 if args.with_ifft else 0}",
         "--top-module", "tb_lnt_corr", "-I" + os.path.join(ROOT, "rtl"), "--Mdir", obj,
         "-o", "sim"]
        + [os.path.join(ROOT, f) for f in sources] + [os.path.join(HERE, "tb_lnt_corr.sv")],
        capture_output=True, text=True,
    )
    if build.returncode != 0:
        print(build.stderr)
        print(f"FAIL {args.name}")
        sys.exit(1)
    run = subprocess.run([os.path.join(obj, "sim")] + run_flags(args.seed), capture_output=True,
                         text=True)
    print(run.stdout.strip())
    if run.returncode != 0 or f"PASS tb_lnt_corr streams={args.streams}" not in run.stdout:
        print(run.stderr.strip())
        print(f"FAIL {args.name}")
        sys.exit(1)
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
