# ============================================================================
# gen_test.py : write the vectors of one top-level test
# ============================================================================

import argparse
import json
import os
import pickle
import sys

from dv.stim import ctx_scenarios, detection_set, scenarios
from dv.stim.lnt_stim import Scenario

SCENARIOS = {
    "occasions": scenarios.scenario_occasions,
    "pairs": scenarios.scenario_pairs,
    "ring": scenarios.scenario_ring,
    "errors": scenarios.scenario_errors,
    "reset": scenarios.scenario_reset,
    "corner": scenarios.scenario_corner,
    "retry_overlap": scenarios.scenario_retry_overlap,
    "bus_error": scenarios.scenario_bus_error,
    "regs": scenarios.scenario_regs,
    "abort": scenarios.scenario_abort,
    "mixed": scenarios.scenario_mixed,
    "ring_size": scenarios.scenario_ring_size,
    "dup_tag": scenarios.scenario_dup_tag,
    "half_release": scenarios.scenario_half_release,
    "abort_full": scenarios.scenario_abort_full,
    "sweep": scenarios.scenario_sweep,
    "control": scenarios.scenario_control,
    "free_alternate": scenarios.scenario_free_alternate,
    "free_rank": scenarios.scenario_free_rank,
    "free_abort": scenarios.scenario_free_abort,
    "free_reset": scenarios.scenario_free_reset,
    "free_lra839": scenarios.scenario_free_lra839,
    "free_guard": scenarios.scenario_free_guard,
    "restricted": scenarios.scenario_restricted,
    "rs_alternate": scenarios.scenario_rs_alternate,
    "rs_abort": scenarios.scenario_rs_abort,
    "rs_abort_sweep": scenarios.scenario_rs_abort_sweep,
    "rs_reset": scenarios.scenario_rs_reset,
    "rs_time": scenarios.scenario_rs_time,
    "rs_tie": scenarios.scenario_rs_tie,
    "beam": scenarios.scenario_beam,
    **ctx_scenarios.SCENARIOS,
}


def generate(case_path, streams, outdir, shard=None, per_shard=None):
    with open(case_path) as f:
        case = json.load(f)
    name = os.path.splitext(os.path.basename(case_path))[0]
    seed = case.get("seed", 1) * 100 + streams + (shard or 0) * 7919
    sc = Scenario(name, streams, seed)
    limit = 0
    if case["scenario"] == "detection":
        if per_shard:
            case["per_shard"] = per_shard
        plans = detection_set.scenario_detection(sc, case, shard or 0)
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "plans.pkl"), "wb") as f:
            pickle.dump([(o.desc, o.rows) for o in plans], f)
    else:
        limit = SCENARIOS[case["scenario"]](sc, case)
    count = sc.finish(outdir, limit or 0)
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--streams", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--shard", type=int, default=None)
    parser.add_argument("--per-shard", type=int, default=None)
    args = parser.parse_args()
    count = generate(args.case, args.streams, args.out, args.shard, args.per_shard)
    print(f"{args.case}: {count} reports expected, vectors in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
