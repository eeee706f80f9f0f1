# ============================================================================
# detection_report.py : detection agreement against the float model
# ============================================================================

import argparse
import os
import pickle
import sys
from concurrent.futures import ProcessPoolExecutor

from dv.model import float_model as fm
from dv.model import lnt_model as lm

AGREEMENT_TARGET = 0.99


def read_records(path):
    """Reports dumped by the testbench, in ring order."""
    reports = []
    with open(path) as f:
        lines = f.read().split("\n")
    i = 0
    while i < len(lines):
        if lines[i].startswith("R "):
            count = int(lines[i].split()[2])
            reports.append([int(x, 16) for x in lines[i + 1:i + 1 + count]])
            i += 1 + count
        else:
            i += 1
    return reports


def detections_of(records):
    found = {}
    for rec in records[1:]:
        preamble = (rec >> 8) & 0xFF
        found[preamble] = (rec >> 32) & 0xFFFFF
    return found


def compare_one(job):
    shard, index, desc, rows, records = job
    if records is None:
        records = lm.report_records(lm.process_packet(desc, rows), desc.tag, index)
    fixed = detections_of(records)
    floating, _ = fm.process_occasion(desc, rows)
    out = []
    for p in range(desc.preambles):
        det_float, w_float, _ = floating[p]
        det_fixed = p in fixed
        if det_fixed != bool(det_float):
            out.append((shard, index, p, "decision", det_fixed, bool(det_float), fixed.get(p), w_float))
        elif det_fixed and abs(fixed[p] - w_float) > desc.nfft:
            out.append((shard, index, p, "timing", True, True, fixed[p], w_float))
    return desc.preambles, len(fixed), out


def collect(dirs, model_only):
    jobs = []
    for shard, d in enumerate(dirs):
        with open(os.path.join(d, "plans.pkl"), "rb") as f:
            plans = pickle.load(f)
        records = None
        if not model_only:
            records = read_records(os.path.join(d, "records.txt"))
            if len(records) != len(plans):
                raise SystemExit(f"{d}: {len(records)} reports for {len(plans)} occasions")
        for i, (desc, rows) in enumerate(plans):
            jobs.append((shard, i, desc, rows, None if records is None else records[i]))
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dirs", nargs="+")
    parser.add_argument("--model-only", action="store_true",
                        help="use the bit-accurate model in place of dumped RTL records")
    parser.add_argument("--check", action="store_true", help="fail below the agreement target")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    jobs = collect(args.dirs, args.model_only)
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(compare_one, jobs, chunksize=4))
    decisions = sum(r[0] for r in results)
    detected = sum(r[1] for r in results)
    problems = [p for r in results for p in r[2]]
    wrong = sum(1 for p in problems if p[3] == "decision")
    timing = sum(1 for p in problems if p[3] == "timing")
    occasions_bad = len({(p[0], p[1]) for p in problems})
    agreement = 1.0 - wrong / max(1, decisions)

    print(f"{'shard':>5} {'occ':>4} {'pre':>4} {'kind':>8} {'fixed':>6} {'float':>6} "
          f"{'w fixed':>8} {'w float':>8}")
    for shard, index, p, kind, a, b, wa, wb in problems:
        print(f"{shard:5d} {index:4d} {p:4d} {kind:>8} {int(a):6d} {int(b):6d} "
              f"{'-' if wa is None else wa:>8} {'-' if wb is None else wb:>8}")
    print(f"occasions {len(jobs)}, decisions {decisions}, detections {detected}")
    print(f"decision agreement {100 * agreement:.3f}% ({wrong} differ), timing beyond one "
          f"sample {timing}, occasions with any difference {occasions_bad}")
    ok = agreement >= AGREEMENT_TARGET and timing == 0
    if args.check:
        print("PASS detection_agreement" if ok else "FAIL detection_agreement")
        return 0 if ok else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
