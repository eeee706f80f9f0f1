#!/usr/bin/env python3
# ============================================================================
# run_det.py : build and run one detector unit test
# ============================================================================
"""Generates the vectors of one scenario with the reference model, builds the
detector testbench for the chosen lane count and runs it."""

import argparse
import os
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

sys.path.insert(0, os.path.dirname(HERE))
from shared_build import verilate  # noqa: E402

RTL = [
    "rtl/lnt_prach_pkg.sv",
    "rtl/lnt_ram_1r1w.sv",
    "rtl/lnt_fifo.sv",
    "rtl/lnt_det_mult.sv",
    "rtl/lnt_det_norm.sv",
    "rtl/lnt_det_thresh.sv",
    "rtl/lnt_det_noise.sv",
    "rtl/lnt_det_zone.sv",
    "rtl/lnt_det_scan.sv",
    "rtl/lnt_det_quot.sv",
    "rtl/lnt_det_plan.sv",
    "rtl/lnt_det_metric.sv",
    "rtl/lnt_det_rscan.sv",
    "rtl/lnt_det_acc.sv",
    "rtl/lnt_det_report.sv",
    "rtl/lnt_det.sv",
    "dv/unit/det/tb_lnt_det.sv",
]

DEFAULT_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-j", "0", "-Irtl"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario")
    parser.add_argument("--name", default=None)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("TEST_SEED", "1")))
    parser.add_argument("--bp", type=int, default=0, help="record backpressure in percent")
    parser.add_argument("--gaps", type=int, default=0, help="input gaps in percent")
    parser.add_argument("--max-latency", type=int, default=0)
    parser.add_argument("--max-stalls", type=int, default=None)
    parser.add_argument("--max-scan", type=int, default=0, help="longest scan in cycles")
    parser.add_argument("--plan-gaps", type=int, default=0, help="plan item gaps in percent")
    parser.add_argument("--max-leftover-wait", type=int, default=0,
                        help="longest wait of a leftover transform beat in cycles")
    args = parser.parse_args()

    name = args.name or "det_" + args.scenario
    work = os.path.join(ROOT, os.environ.get("TEST_DIR", os.path.join("build", "det", name)))
    os.makedirs(work, exist_ok=True)
    stim = os.path.join(work, "det.stim")
    expect = os.path.join(work, "det.exp")

    subprocess.run([sys.executable, os.path.join(HERE, "det_model.py"), args.scenario,
                    "--seed", str(args.seed), "--lanes", str(args.lanes),
                    "--stim", stim, "--expect", expect], check=True)

    flags = shlex.split(os.environ.get("VERILATOR_BUILD_FLAGS", "")) or DEFAULT_FLAGS
    build = (["verilator"] + flags + ["--top-module", "tb_lnt_det", "-GLanes=%d" % args.lanes,
                                      "-o", "tb_lnt_det"] + RTL)
    obj, _ = verilate(build, os.path.join(work, "obj"), cwd=ROOT, check=True,
                      stdout=subprocess.DEVNULL)

    run = [os.path.join(obj, "tb_lnt_det"), "+name=" + name, "+stim=" + stim,
           "+expect=" + expect, "+bp=%d" % args.bp, "+gaps=%d" % args.gaps,
           "+seed=%d" % args.seed, "+max_latency=%d" % args.max_latency,
           "+max_scan=%d" % args.max_scan, "+plan_gaps=%d" % args.plan_gaps,
           "+max_leftover_wait=%d" % args.max_leftover_wait]
    if args.max_stalls is not None:
        run.append("+max_stalls=%d" % args.max_stalls)
    run += shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", ""))
    result = subprocess.run(run, cwd=work, capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    sys.stderr.write(result.stderr)
    passed = result.returncode == 0 and ("PASS " + name) in result.stdout.splitlines()
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
