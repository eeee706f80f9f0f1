# ============================================================================
# detection_report.py : detection agreement against the float model
# ============================================================================

import argparse
import json
import os
import pickle
import sys
from concurrent.futures import ProcessPoolExecutor

# One BLAS thread per worker, because the small solves run about 20 times
# slower when every worker starts a thread per core.
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

from dv.model import float_model as fm  # noqa: E402
from dv.model import lnt_model as lm  # noqa: E402

AGREEMENT_TARGET = 0.99
DELAY_SLACK = 2.0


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


# ----------------------------------------------------------------------------
# One occasion
# ----------------------------------------------------------------------------


def compare_one(job):
    """Decisions of one occasion: fixed point, float, float with IRC bypass."""
    shard, index, desc, rows, records, truth = job
    if records is None:
        records = lm.report_records(lm.process_packet(desc, rows), desc.tag, index)
    fixed = detections_of(records)
    samples = fm.occasion_samples(desc, rows)
    white, _ = fm.process_occasion(desc, rows, samples=samples)
    bypass, _ = fm.process_occasion(desc, rows, bypass=1, samples=samples)
    delays = {}
    for ue in truth["ues"]:
        delays.setdefault(ue["preamble"], []).append(ue["delay"])

    # a UE counts as found only with its peak near its own delay
    def found(decision, p):
        detected, w, _ = decision
        return bool(detected) and any(abs(w / desc.nfft - t) <= DELAY_SLACK for t in delays[p])

    decisions = []
    for p in range(desc.preambles):
        det_float, w_float, _ = white[p]
        sent = p in delays
        decisions.append(dict(preamble=p, fixed=p in fixed, w_fixed=fixed.get(p),
                              float=bool(det_float), w_float=int(w_float),
                              bypass=bool(bypass[p][0]), sent=sent,
                              float_found=sent and found(white[p], p),
                              bypass_found=sent and found(bypass[p], p)))
    return dict(shard=shard, index=index, kind=truth["kind"], nfft=desc.nfft,
                source=desc.cov_src, full=truth["streams"] == truth["build_streams"],
                interfered=bool(truth["interferers"]), decisions=decisions)


def collect(dirs, model_only):
    """Jobs of every shard, and the shards left out for missing reports."""
    jobs = []
    missing = []
    for d in dirs:
        shard = os.path.basename(os.path.normpath(d))
        with open(os.path.join(d, "plans.pkl"), "rb") as f:
            plans = pickle.load(f)
        with open(os.path.join(d, "truth.json")) as f:
            truth = json.load(f)
        if len(truth) != len(plans):
            raise SystemExit(f"{d}: truth of {len(truth)} occasions for {len(plans)} plans")
        records = None
        if not model_only:
            path = os.path.join(d, "records.txt")
            records = read_records(path) if os.path.exists(path) else []
            if len(records) != len(plans):
                missing.append(f"{shard} ({len(records)} reports for {len(plans)} occasions)")
                continue
        for i, (desc, rows) in enumerate(plans):
            jobs.append((shard, i, desc, rows, None if records is None else records[i], truth[i]))
    return jobs, missing


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------


def percent(part, whole):
    return f"{100.0 * part / whole:7.3f}% ({part} of {whole})" if whole else "      - (none)"


def agreement(decisions):
    same = sum(1 for d in decisions if d["fixed"] == d["float"])
    return same, len(decisions)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dirs", nargs="+")
    parser.add_argument("--model-only", action="store_true",
                        help="use the bit-accurate model in place of dumped RTL records")
    parser.add_argument("--check", action="store_true", help="fail below the agreement target")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    jobs, missing = collect(args.dirs, args.model_only)
    for text in missing:
        print(f"left out: {text}")
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(compare_one, jobs, chunksize=4))

    # disagreements
    wrong = []
    for r in results:
        for d in r["decisions"]:
            if d["fixed"] != d["float"]:
                wrong.append((r, d, "decision"))
            elif d["fixed"] and abs(d["w_fixed"] - d["w_float"]) > r["nfft"]:
                wrong.append((r, d, "timing"))
    print(f"{'shard':>14} {'occ':>4} {'kind':>14} {'src':>3} {'pre':>4} {'what':>8} {'fixed':>6} "
          f"{'float':>6} {'w fixed':>8} {'w float':>8}")
    for r, d, what in wrong:
        w_fixed = "-" if d["w_fixed"] is None else d["w_fixed"]
        print(f"{r['shard']:>14} {r['index']:4d} {r['kind']:>14} {r['source']:3d} {d['preamble']:4d} "
              f"{what:>8} {int(d['fixed']):6d} {int(d['float']):6d} {w_fixed:>8} {d['w_float']:>8}")
    print(f"disagreements: {len(wrong)}")
    print()

    ok = not missing
    for title, source in (("all occasions", None), ("sequence source (COV_SRC 0)", 0),
                          ("preamble-free source (COV_SRC 1)", 1)):
        subset = [r for r in results if source is None or r["source"] == source]
        print(f"== {title}")
        same, total, timing_checked, timing_bad = figures(subset)
        passed = total > 0 and same >= AGREEMENT_TARGET * total and timing_bad == 0
        ok = ok and passed
        print(f"agreement target {AGREEMENT_TARGET:.0%} and timing within one sample: "
              f"{'met' if passed else 'NOT MET'}")
        print()

    print(f"{'kind':<16} {'source':>6} {'occasions':>9} {'full':>5} {'decisions':>9} {'agreement':>28}")
    for kind in sorted({r["kind"] for r in results}):
        group = [r for r in results if r["kind"] == kind]
        decisions = [d for r in group for d in r["decisions"]]
        print(f"{kind:<16} {group[0]['source']:6d} {len(group):9d} {sum(r['full'] for r in group):5d} "
              f"{len(decisions):9d} {percent(*agreement(decisions)):>28}")

    if args.check:
        print("PASS detection_agreement" if ok else "FAIL detection_agreement")
        return 0 if ok else 1
    return 0


def figures(results):
    """Agreement and float-model rates of a set of occasions."""
    every = [d for r in results for d in r["decisions"]]
    interfered = [d for r in results if r["interfered"] for d in r["decisions"]]
    clean = [d for r in results if not r["interfered"] for d in r["decisions"]]
    float_yes = [d for d in every if d["float"]]
    float_no = [d for d in every if not d["float"]]
    timing = [abs(d["w_fixed"] - d["w_float"]) <= r["nfft"]
              for r in results for d in r["decisions"] if d["fixed"] and d["float"]]

    interfered_occasions = sum(1 for r in results if r["interfered"])
    full_occasions = sum(1 for r in results if r["full"])
    print(f"occasions {len(results)}, {full_occasions} at full stream count, "
          f"{interfered_occasions} with interferers, decisions {len(every)}, "
          f"float detections {len(float_yes)}")
    print(f"agreement, all decisions              {percent(*agreement(every))}")
    print(f"agreement, occasions with interferers {percent(*agreement(interfered))}")
    print(f"agreement, occasions without          {percent(*agreement(clean))}")
    print(f"agreement, float detects              {percent(*agreement(float_yes))}")
    print(f"agreement, float does not detect      {percent(*agreement(float_no))}")
    print(f"timing within one sample              {percent(sum(timing), len(timing))}")

    # gain of interference rejection in the float model, a UE found within
    # DELAY_SLACK samples of its delay
    print(f"{'float model':<28} {'detection, whitened':>28} {'detection, IRC bypass':>28} "
          f"{'false alarm, whitened':>28} {'false alarm, bypass':>28}")
    for label, group in (("occasions with interferers", interfered), ("occasions without", clean),
                         ("all occasions", every)):
        sent = [d for d in group if d["sent"]]
        idle = [d for d in group if not d["sent"]]
        print(f"{label:<28} "
              f"{percent(sum(d['float_found'] for d in sent), len(sent)):>28} "
              f"{percent(sum(d['bypass_found'] for d in sent), len(sent)):>28} "
              f"{percent(sum(d['float'] for d in idle), len(idle)):>28} "
              f"{percent(sum(d['bypass'] for d in idle), len(idle)):>28}")
    same, total = agreement(every)
    return same, total, len(timing), len(timing) - sum(timing)


if __name__ == "__main__":
    sys.exit(main())
