#!/usr/bin/env python3
# ============================================================================
# run_det_quot.py : build and run the quotient check of the detector
# ============================================================================
"""Builds tb_lnt_det_quot, which checks lnt_det_quot on every dividend below
2^20 and the ghost offset and zone start forms it serves."""

import os
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

sys.path.insert(0, os.path.dirname(HERE))
from shared_build import verilate  # noqa: E402

RTL = ["rtl/lnt_prach_pkg.sv", "rtl/lnt_det_quot.sv", "dv/unit/det/tb_lnt_det_quot.sv"]
DEFAULT_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-j", "0", "-Irtl"]


def main():
    name = os.environ.get("TEST_NAME", "det_quot")
    work = os.path.join(ROOT, os.environ.get("TEST_DIR", os.path.join("build", "det", name)))
    os.makedirs(work, exist_ok=True)
    flags = shlex.split(os.environ.get("VERILATOR_BUILD_FLAGS", "")) or DEFAULT_FLAGS
    build = ["verilator"] + flags + ["--top-module", "tb_lnt_det_quot", "-o", "tb_lnt_det_quot"]
    obj, _ = verilate(build + RTL, os.path.join(work, "obj"), cwd=ROOT, check=True,
                      stdout=subprocess.DEVNULL)
    run = [os.path.join(obj, "tb_lnt_det_quot")]
    run += shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", ""))
    result = subprocess.run(run, cwd=work, capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    sys.stderr.write(result.stderr)
    passed = result.returncode == 0 and "PASS det_quot" in result.stdout.splitlines()
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
