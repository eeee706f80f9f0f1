#!/usr/bin/env python3
# ============================================================================
# run_corr.py : build and run the correlator unit test
# ============================================================================
"""Runs the correlator testbench for one build (16 or 4 streams)."""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))

sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from shared_build import build_and_run  # noqa: E402
import lnt_model  # noqa: E402

RTL = [
    "rtl/lnt_prach_pkg.sv",
    "rtl/lnt_zc_pkg.sv",
    "rtl/lnt_fifo.sv",
    "rtl/lnt_zc_table.sv",
    "rtl/lnt_zc.sv",
    "rtl/lnt_shift_plan.sv",
    "rtl/lnt_corr_walk.sv",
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

LENGTH = lnt_model.LRA_LENGTH[1]
TYPE_A = lnt_model.CS_TYPE_A
TYPE_B = lnt_model.CS_TYPE_B
PLAN_ROOT, PLAN_ZONE, PLAN_END = 0, 1, 2


def pick_root(rng, ncs, cs_set, usable, du_below=None):
    """A root u whose shift plan has zones (usable) or none."""
    while True:
        u = rng.randint(1, LENGTH - 1)
        du, _ = lnt_model.shift_distance(u)
        zones = len(lnt_model.shift_plan(du, ncs, cs_set))
        if du_below is not None and du >= du_below:
            continue
        if (zones > 0) == usable and zones <= 12:
            return u


def restricted_walk(cs_set, ncs, preambles, roots):
    """Walk of section 7.11.4: walked roots, zone counts and plan items."""
    items = []
    zones_list = []
    base = 0
    correlated = 0
    for r, u in enumerate(roots):
        du, sign = lnt_model.shift_distance(u)
        starts = lnt_model.shift_plan(du, ncs, cs_set)
        zones_list.append(len(starts))
        if starts:
            correlated += 1
            items.append((PLAN_ROOT, r, 0, base, len(starts), du, int(sign < 0), 0, 0))
            items += [(PLAN_ZONE, 0, 0, 0, 0, 0, 0, start, 0) for start in starts]
        base += len(starts)
        if base >= preambles:
            break
    items.append((PLAN_END, 0, correlated, min(preambles, base), 0, 0, 0, 0,
                  int(base < preambles)))
    return zones_list, items


def restricted_scenarios(rng):
    """Root lists of the restricted walks: (name, set, NCS, PREAMBLES, roots)."""
    scenarios = []
    ncs = 100
    pattern = [True, False, False, True, False, True]
    scenarios.append(("skipped roots in the middle", TYPE_A, ncs, 64,
                      [pick_root(rng, ncs, TYPE_A, use) for use in pattern]))
    ncs = 55
    pattern = [True, True, False, False, False]
    scenarios.append(("last roots skipped", TYPE_B, ncs, 64,
                      [pick_root(rng, ncs, TYPE_B, use) for use in pattern]))
    ncs = 137
    scenarios.append(("no usable root", TYPE_B, ncs, 64,
                      [pick_root(rng, ncs, TYPE_B, False, du_below=137) for _ in range(4)]))
    # PREAMBLES falls inside the zones of the second correlated root
    ncs = 32
    roots = [pick_root(rng, ncs, TYPE_A, use) for use in (False, True, True, True, True)]
    zones = [len(lnt_model.shift_plan(lnt_model.shift_distance(u)[0], ncs, TYPE_A)) for u in roots]
    preambles = zones[1] + max(1, zones[2] // 2)
    if zones[2] == 1:
        preambles = zones[1] + 1
    scenarios.append(("ended by PREAMBLES", TYPE_A, ncs, preambles, roots))
    ncs = 22
    pattern = [False, True, False, True]
    scenarios.append(("first root skipped", TYPE_B, ncs, 64,
                      [pick_root(rng, ncs, TYPE_B, use) for use in pattern]))
    return scenarios


def write_scenarios(path, rng):
    with open(path, "w") as out:
        scenarios = restricted_scenarios(rng)
        out.write(f"{len(scenarios)}\n")
        for name, cs_set, ncs, preambles, roots in scenarios:
            zones, items = restricted_walk(cs_set, ncs, preambles, roots)
            out.write(f"{cs_set} {ncs} {preambles} {len(roots)} {len(zones)} {len(items)}\n")
            out.write(" ".join(str(u) for u in roots) + "\n")
            out.write(" ".join(str(z) for z in zones) + "\n")
            for item in items:
                out.write(" ".join(str(v) for v in item) + "\n")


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
    scenarios = os.path.join(build_dir, "restricted_walks.txt")
    write_scenarios(scenarios, random.Random(args.seed))

    build_and_run(args.name, "tb_lnt_corr", sources + ["dv/unit/corr/tb_lnt_corr.sv"], build_dir,
                  args.seed, plusargs=[f"+walks={scenarios}"],
                  params=[f"NumStreams={args.streams}", f"WithIfft={1 if args.with_ifft else 0}"],
                  marker=f"PASS tb_lnt_corr streams={args.streams}")
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
