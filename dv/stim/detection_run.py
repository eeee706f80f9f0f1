# ============================================================================
# detection_run.py : full detection set over sharded simulator runs
# ============================================================================

import argparse
import json
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
CASE = ROOT / "dv" / "tests" / "cases" / "detection.json"
BUILDS = {16: "rtl/lnt_prach_large.f", 4: "rtl/lnt_prach_small.f"}
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique",
                   "--x-assign", "unique", "-Irtl"]
TB = ["dv/tb/tb_lnt_prach.sv", "dv/tb/tb_ru_source.sv", "dv/tb/tb_axi_mem.sv"]


def build(streams, out, jobs):
    obj = out / f"obj_{streams}"
    command = (["verilator"] + VERILATOR_FLAGS + ["-j", str(jobs)]
               + ["--top-module", "tb_lnt_prach", "-Mdir", str(obj), "-o", "sim"] + TB
               + ["-f", BUILDS[streams], f"-GNUM_STREAMS={streams}"])
    with open(out / f"build_{streams}.log", "w") as log:
        subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=True)
    return obj / "sim"


def run_shard(sim, streams, shard, per_shard, out):
    directory = out / f"shard_{streams}_{shard:02d}"
    directory.mkdir(parents=True, exist_ok=True)
    command = [str(sim), "+verilator+rand+reset+2", f"+verilator+seed+{shard + 1}",
               f"+test_name=detection_{streams}_{shard}", f"+test_dir={directory.relative_to(ROOT)}",
               "+case=detection", f"+shard={shard}", f"+per_shard={per_shard}", "+dump",
               "+max_cycles=200000000"]
    start = time.monotonic()
    with open(directory / "run.log", "w") as log:
        status = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
    text = (directory / "run.log").read_text(errors="replace")
    passed = status == 0 and f"PASS detection_{streams}_{shard}" in text
    return directory, passed, time.monotonic() - start


def generate_shard(streams, shard, per_shard, out):
    """Vectors and model reports only, for a run without the simulator."""
    directory = out / f"model_{streams}_{shard:02d}"
    start = time.monotonic()
    command = [sys.executable, "-m", "dv.stim.gen_test", str(CASE), "--streams", str(streams),
               "--out", str(directory), "--shard", str(shard), "--per-shard", str(per_shard)]
    status = subprocess.run(command, cwd=ROOT, stdout=subprocess.DEVNULL).returncode
    return directory, status == 0, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-jobs", type=int, default=None,
                        help="compile jobs of each Verilator build, --jobs by default")
    parser.add_argument("--out", default=str(ROOT / "build" / "verif" / "detection"))
    parser.add_argument("--shards", type=int, default=None, help="shards per build")
    parser.add_argument("--model-only", action="store_true",
                        help="compare the bit-accurate model, not the RTL, with the float model")
    parser.add_argument("--beam-only", action="store_true",
                        help="compare the beam-mode occasions alone")
    args = parser.parse_args()

    case = json.loads(CASE.read_text())
    shards = args.shards or case["shards"] // len(BUILDS)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    if args.model_only:
        jobs = [(n, s, case["per_shard"], out) for n in BUILDS for s in range(shards)]
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(lambda j: generate_shard(*j), jobs))
    else:
        sims = {n: build(n, out, args.build_jobs or args.jobs) for n in BUILDS}
        jobs = [(sims[n], n, s, case["per_shard"], out) for n in BUILDS for s in range(shards)]
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(lambda j: run_shard(*j), jobs))
    failed = [str(d) for d, ok, _ in results if not ok]
    for d, ok, seconds in results:
        print(f"{d.name:20} {'PASS' if ok else 'FAIL'} {seconds:8.1f} s")
    report = subprocess.run([sys.executable, "-m", "dv.stim.detection_report", "--check",
                             "-j", str(args.jobs)] + (["--model-only"] if args.model_only else [])
                            + (["--beam-only"] if args.beam_only else [])
                            + [str(d) for d, _, _ in results], cwd=ROOT)
    print(f"detection set: {len(jobs) * case['per_shard']} occasions, "
          f"{time.monotonic() - start:.0f} s wall clock on {args.jobs} jobs")
    if failed:
        print("shards that failed record checks: " + ", ".join(failed))
    return 1 if failed or report.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
