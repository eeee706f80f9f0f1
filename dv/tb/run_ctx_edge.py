#!/usr/bin/env python3
# ============================================================================
# run_ctx_edge.py : transfers placed at the end of a context reset
# ============================================================================
"""Find the end of a context reset from two probe runs, then replay the case
with one transfer placed in that cycle and one cycle earlier."""

import argparse
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.unit.shared_build import verilate, verilator_flags  # noqa: E402

BUILDS = {"small": ("rtl/lnt_prach_small.f", 4), "large": ("rtl/lnt_prach_large.f", 16)}
TESTBENCH = ["dv/tb/tb_lnt_prach.sv", "dv/tb/tb_ru_source.sv", "dv/tb/tb_axi_mem.sv"]
RUN_TIMEOUT = 1800

RESET_LINE = re.compile(r"^context (\d+) reset: access phase in cycle (\d+)", re.MULTILINE)
PROBE_LINE = re.compile(r"^CTXEDGE context (\d+) offset (\d+): RESETTING first read low with "
                        r"access phase in cycle (\d+)", re.MULTILINE)
EDGE_LINE = re.compile(r"^CTXEDGE context (\d+): write \S+ of \S+ with access phase in cycle (\d+)",
                       re.MULTILINE)


def fail(name, text):
    print(f"run_ctx_edge: {text}")
    print(f"FAIL {name}")
    sys.exit(1)


def build(name, build_name, folder):
    file_list, streams = BUILDS[build_name]
    command = (["verilator"] + verilator_flags() + [f"-GNUM_STREAMS={streams}"]
               + ["--top-module", "tb_lnt_prach", "-I" + str(ROOT / "rtl"), "-o", "sim"]
               + TESTBENCH + ["-f", file_list])
    obj, compiled = verilate(command, folder / "obj", cwd=ROOT, capture_output=True, text=True)
    if compiled.returncode != 0:
        print(compiled.stdout[-4000:])
        print(compiled.stderr[-4000:])
        fail(name, "build failed")
    return Path(obj) / "sim"


def simulate(name, sim, folder, run, case, plusargs, must_pass=True):
    """One run of the case in its own folder; return its output and verdict."""
    directory = folder / run
    directory.mkdir(parents=True, exist_ok=True)
    flags = shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", ""))
    flags = [f for f in flags if not f.startswith(("+test_name=", "+test_dir="))]
    if not any(f.startswith("+verilator+seed+") for f in flags):
        flags += [f"+verilator+seed+{os.environ.get('TEST_SEED', '1')}", "+verilator+rand+reset+2"]
    # every run of a coverage build writes its own file
    if any(f.startswith("+verilator+coverage+file+") for f in flags):
        flags.append(f"+verilator+coverage+file+{folder / f'coverage_{run}.dat'}")
    command = ([str(sim)] + flags
               + [f"+test_name={name}_{run}", f"+test_dir={os.path.relpath(directory, ROOT)}",
                  f"+case={case}"] + plusargs)
    log = directory / "run.log"
    with open(log, "w") as handle:
        try:
            status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=RUN_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            status = "timeout"
    output = log.read_text(errors="replace")
    passed = re.search(rf"^PASS {re.escape(name)}_{run}\s*$", output, re.MULTILINE)
    error = re.search(r"^(\[\d+\] )?%(Error|Fatal)", output, re.MULTILINE)
    print(f"run {run}: +case={case} {' '.join(plusargs)}: status {status}, "
          f"{'PASS' if passed and not error and status == 0 else 'FAIL'}")
    for line in output.splitlines():
        if line.startswith("CTXEDGE") or RESET_LINE.match(line):
            print(f"  {line}")
    ok = status == 0 and passed and not error
    if not ok:
        print("\n".join(output.splitlines()[-15:]))
        print(f"run_ctx_edge: run {run} failed, see {os.path.relpath(log, ROOT)}")
        if must_pass:
            fail(name, f"run {run} failed")
    return output, ok


def reset_cycle(name, output, run, ctx):
    found = [int(c) for k, c in RESET_LINE.findall(output) if int(k) == ctx]
    if len(found) != 1:
        fail(name, f"run {run}: {len(found)} resets of context {ctx}, one expected")
    return found[0]


def edge_cycle(name, output, run, ctx):
    found = [int(c) for k, c in EDGE_LINE.findall(output) if int(k) == ctx]
    if len(found) != 1:
        fail(name, f"run {run}: {len(found)} edge transfers of context {ctx}, one expected")
    return found[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=BUILDS, required=True)
    parser.add_argument("--case", default="ctx_edge", help="cases <case>_push, _write, _early")
    parser.add_argument("--ctx", type=int, default=1)
    parser.add_argument("--name", default=os.environ.get("TEST_NAME", "ctx_edge"))
    options = parser.parse_args()
    name = options.name
    folder = ROOT / os.environ.get("TEST_DIR", f"build/test/{name}")
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("coverage_*.dat"):
        old.unlink()
    sim = build(name, options.build, folder)
    ctx = options.ctx
    push, write, early = (f"{options.case}_{v}" for v in ("push", "write", "early"))

    # A read returns the state of its setup cycle, and a write acts in its
    # access cycle, as CMD.RESET raises RESETTING in the cycle after it. The
    # end cycle is therefore the setup cycle of the first read that shows
    # RESETTING low. Reads are two cycles apart, so each probe leaves the end
    # in one of two cycles and the probes offset by one cycle give it exactly.
    lows = []
    commands = []
    for offset in (0, 1):
        run = f"probe{offset}"
        output, _ = simulate(name, sim, folder, run, push,
                             ["+ctx_edge_mode=probe", f"+ctx_edge_offset={offset}"])
        commands.append(reset_cycle(name, output, run, ctx))
        found = [int(c) for k, o, c in PROBE_LINE.findall(output) if int(k) == ctx]
        if len(found) != 1:
            fail(name, f"run {run}: no probe result of context {ctx}")
        lows.append(found[0])
    if commands[0] != commands[1]:
        fail(name, f"CMD.RESET in cycles {commands} of the probes, the runs are not repeatable")
    if abs(lows[0] - lows[1]) != 1:
        fail(name, f"first low reads in cycles {lows} do not bound one end cycle")
    end = min(lows) - 1
    print(f"context {ctx}: CMD.RESET access phase in cycle {commands[0]}, first cycle with "
          f"RESETTING low {end}, {end - commands[0]} cycles later")

    # replays with the transfer in the end cycle and one cycle before
    replays = (("push", push, end), ("write", write, end), ("early", early, end - 1))
    failed = []
    for run, case, wanted in replays:
        output, ok = simulate(name, sim, folder, run, case,
                              ["+ctx_edge_mode=at", f"+ctx_edge_cycle={wanted}"], must_pass=False)
        if reset_cycle(name, output, run, ctx) != commands[0]:
            fail(name, f"run {run}: CMD.RESET not in cycle {commands[0]}, not repeatable")
        placed = edge_cycle(name, output, run, ctx)
        if placed != wanted:
            fail(name, f"run {run}: transfer in cycle {placed}, wanted {wanted}")
        if not ok:
            failed.append(run)
    if failed:
        fail(name, f"replays {', '.join(failed)} failed")
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
