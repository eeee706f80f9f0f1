#!/usr/bin/env python3
# ============================================================================
# run_plan.py : build and run the shift planner unit test
# ============================================================================
"""Writes planner walks with their expected plans and items from the model,
then builds and runs the planner testbench on them."""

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

RTL = ["rtl/lnt_prach_pkg.sv", "rtl/lnt_zc_pkg.sv", "rtl/lnt_shift_plan.sv"]

# Restricted NCS of the standard's tables, 1.25 kHz and 5 kHz spacing
NCS_A_1K25 = [15, 18, 22, 26, 32, 38, 46, 55, 68, 82, 100, 128, 158, 202, 237]
NCS_B_1K25 = [15, 18, 22, 26, 32, 38, 46, 55, 68, 82, 100, 118, 137]
NCS_A_5K = [36, 57, 72, 81, 89, 94, 103, 112, 121, 132, 137, 152, 173, 195, 216, 237]
NCS_B_5K = [36, 57, 60, 63, 65, 68, 71, 77, 81, 85, 97, 109, 122, 137]

PLAN_ROOT, PLAN_ZONE, PLAN_END = 0, 1, 2


def walk(dus, ncs, cs_set, preambles):
    """Walk of section 7.11.4 over (du, negative) pairs: walked roots, plans, items."""
    plans = []
    items = []
    base = 0
    correlated = 0
    walked = 0
    for r, (du, negative) in enumerate(dus):
        starts = lnt_model.shift_plan(du, ncs, cs_set)
        zones = len(starts)
        last = (base + zones >= preambles) or (r + 1 == len(dus))
        plans.append((zones, int(last)))
        if zones:
            correlated += 1
            items.append((PLAN_ROOT, r, 0, base, zones, du, negative, 0, 0))
            items += [(PLAN_ZONE, 0, 0, 0, 0, 0, 0, start, 0) for start in starts]
        base += zones
        walked += 1
        if last:
            break
    items.append((PLAN_END, 0, correlated, min(preambles, base), 0, 0, 0, 0,
                  int(base < preambles)))
    return walked, plans, items


def occasions(rng):
    """Every du of 1 to 419 for every NCS of the tables and some random NCS, both types."""
    table = sorted(set(NCS_A_1K25 + NCS_B_1K25 + NCS_A_5K + NCS_B_5K))
    extra = sorted(rng.sample([n for n in range(15, 840) if n not in table], 12))
    extra += [15, 839, 838, 420, 419, 280, 279]
    result = []
    for cs_set in (lnt_model.CS_TYPE_A, lnt_model.CS_TYPE_B):
        for ncs in table + extra:
            pending = list(range(1, 420))
            rng.shuffle(pending)
            while pending:
                roots = min(rng.choice([64, 64, 64, rng.randint(1, 64)]), len(pending))
                preambles = rng.choice([64, 64, rng.randint(1, 64)])
                chunk = [(du, rng.randint(0, 1)) for du in pending[:roots]]
                walked, plans, items = walk(chunk, ncs, cs_set, preambles)
                pending = pending[walked:]
                flush = 0
                # Some walks are cut by a flush and done again
                if rng.random() < 0.01:
                    flush = rng.randint(1, 400)
                result.append((cs_set, ncs, preambles, roots, rng.randint(0, 255) % 16, flush,
                               chunk[:walked], plans, items))
                if flush:
                    result.append((cs_set, ncs, preambles, roots, rng.randint(0, 255) % 16, 0,
                                   chunk[:walked], plans, items))
    return result


def write_vectors(path, walks):
    with open(path, "w") as out:
        out.write(f"{len(walks)}\n")
        for cs_set, ncs, preambles, roots, entry, flush, dus, plans, items in walks:
            out.write(f"{cs_set} {ncs} {preambles} {roots} {entry} {flush} {len(dus)} {len(items)}\n")
            for (du, negative), (zones, last) in zip(dus, plans):
                out.write(f"{du} {negative} {zones} {last}\n")
            for item in items:
                out.write(" ".join(str(v) for v in item) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "xform", "plan"))
    parser.add_argument("--seed", type=int, default=int(os.environ.get("TEST_SEED", "1")))
    parser.add_argument("--name", default="plan_exhaustive")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    rng = random.Random(args.seed)
    walks = occasions(rng)
    vectors = os.path.join(args.build, "plan_vectors.txt")
    write_vectors(vectors, walks)
    roots = sum(len(w[6]) for w in walks)
    print(f"{len(walks)} walks, {roots} roots")

    build_and_run(args.name, "tb_lnt_shift_plan", RTL + ["dv/unit/plan/tb_lnt_shift_plan.sv"],
                  args.build, args.seed, plusargs=[f"+vectors={vectors}"])
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
