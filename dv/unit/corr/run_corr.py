#!/usr/bin/env python3
# ============================================================================
# run_corr.py : build and run the correlator unit test
# ============================================================================
"""Runs the correlator testbench for one build (16 or 4 streams)."""

import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

sys.path.insert(0, os.path.dirname(HERE))
from unit_flags import run_flags, verilator_flags  # noqa: E402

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
