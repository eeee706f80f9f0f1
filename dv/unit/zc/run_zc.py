#!/usr/bin/env python3
# ============================================================================
# run_zc.py : build and run the Zadoff-Chu generator unit test
# ============================================================================
"""Checks the specification formula against the DFT of the sequence for every
root, then runs the generator testbench over every root of both lengths."""

import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from shared_build import build_and_run  # noqa: E402
import lnt_model  # noqa: E402

RTL = ["rtl/lnt_prach_pkg.sv", "rtl/lnt_zc_pkg.sv", "rtl/lnt_zc_table.sv", "rtl/lnt_zc.sv"]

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
    distances = os.path.join(args.build, "shift_distances.txt")
    with open(distances, "w") as out:
        for u in range(1, lnt_model.LRA_LENGTH[1]):
            du, sign = lnt_model.shift_distance(u)
            out.write(f"{u} {du} {int(sign < 0)}\n")
    build_and_run(args.name, "tb_lnt_zc", RTL + ["dv/unit/zc/tb_lnt_zc.sv"], args.build, args.seed,
                  plusargs=[f"+distances={distances}"])
    if dft.returncode != 0 or "PASS check_zc_dft" not in dft.stdout:
        print(f"FAIL {args.name}")
        sys.exit(1)
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
