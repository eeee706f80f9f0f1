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

import numpy as np  # noqa: E402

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


SET_NAMES = ("unrestricted (CS_SET 0)", "type A (CS_SET 1)", "type B (CS_SET 2)")


def detections_of(records):
    """Timing and ghost position of every detection record."""
    found = {}
    for rec in records[1:]:
        preamble = (rec >> 8) & 0xFF
        ghost = (rec >> 4) & 0x7
        found[preamble] = ((rec >> 32) & 0xFFFFF, ghost - 8 if ghost & 4 else ghost)
    return found


def timing_gap(desc, a, b):
    """Distance of two timings in units of 1/N sample, around the L x N circle."""
    span = desc.length * desc.nfft
    return abs((a - b + span // 2) % span - span // 2)


def section_exponents(desc, rows, beams):
    """Beam stream exponents by the rule of section 2.5, from float beams.

    A word takes the largest TUSER exponent of its port beats, raised until
    its fit set holds in 15 bits, and a beam the largest exponent over its
    named words. The loading is added after every stream is aligned to its
    own exponent, so the float reference must scale the beams as the block
    does, as it scales direct streams by the rule of section 2.2.
    fm.beam_samples gives the smallest exponent that holds each beam instead,
    and the agreement with that scaling is printed for information.
    """
    beats = desc.row_beats
    tuser = np.full((desc.symbols, beats), -1, dtype=np.int64)
    for (_, symbol), words in rows.items():
        tuser[symbol] = np.maximum(tuser[symbol], [e for _, e in words])
    lane = np.arange(4 * beats).reshape(beats, 4)
    in_sequence = (lane >= desc.kbar) & (lane < desc.kbar + desc.length)
    fit = np.ones_like(in_sequence) if desc.cov_src else in_sequence
    named = fit.any(axis=1)
    parts = np.stack([beams.real, beams.imag], axis=-1).reshape(beams.shape[0], desc.symbols,
                                                                 beats, 4, 2)
    scaled = np.abs(np.round(parts / 2.0 ** tuser[None, :, :, None, None]))
    peak = np.where(fit[None, None, :, :, None], scaled, 0).max(axis=(3, 4))
    rise = np.maximum(0, np.ceil(np.log2(peak + 1.0)).astype(np.int64) + 1 - 15)
    return (tuser[None] + rise)[:, :, named].max(axis=(1, 2))


# ----------------------------------------------------------------------------
# One occasion
# ----------------------------------------------------------------------------


def compare_one(job):
    """Decisions of one occasion: fixed point, float, float with IRC bypass."""
    shard, index, desc, rows, records, truth = job
    beam = bool(desc.ports_log2)
    if beam:
        weights = truth["weights"]
        if records is None:
            ordered = [(tuple(key), rows[tuple(key)]) for key in truth["order"]]
            result = lm.process_beam_packet(desc, weights, ordered)
            records = lm.report_records(result, desc.tag, index)
        samples = fm.beam_samples(desc, weights, rows)
    else:
        if records is None:
            records = lm.report_records(lm.process_packet(desc, rows), desc.tag, index)
        samples = fm.occasion_samples(desc, rows)
    fixed = detections_of(records)
    ghosts = {}
    own_white = None
    if beam:
        own_white, _ = fm.process_occasion(desc, rows, samples=samples)
        samples = (samples[0], section_exponents(desc, rows, samples[0]))
    white, _ = fm.process_occasion(desc, rows, samples=samples, ghosts=ghosts)
    if own_white is None:
        own_white = white
    bypass, _ = fm.process_occasion(desc, rows, bypass=1, samples=samples)
    delays = {}
    zones = {}
    for ue in truth["ues"]:
        delays.setdefault(ue["preamble"], []).append(ue["delay"])
        zones.setdefault(ue["preamble"], ue.get("zone"))

    # a UE counts as found only with its peak near its own delay
    def found(decision, p):
        detected, w, _ = decision
        return bool(detected) and any(timing_gap(desc, w, round(t * desc.nfft))
                                      <= DELAY_SLACK * desc.nfft for t in delays[p])

    # the preambles searched, fewer than PREAMBLES when a restricted walk runs short
    decisions = []
    for p in sorted(white):
        det_float, w_float, _ = white[p]
        sent = p in delays
        w_fixed, ghost_fixed = fixed.get(p, (None, None))
        decisions.append(dict(preamble=p, fixed=p in fixed, w_fixed=w_fixed,
                              float=bool(det_float), w_float=int(w_float),
                              ghost_fixed=ghost_fixed, ghost_float=ghosts.get(p, 0),
                              gap=None if w_fixed is None else timing_gap(desc, w_fixed, w_float),
                              bypass=bool(bypass[p][0]), sent=sent, zone=zones.get(p),
                              float_own=bool(own_white[p][0]),
                              float_found=sent and found(white[p], p),
                              bypass_found=sent and found(bypass[p], p)))
    extra = sorted(set(fixed) - set(white))
    return dict(shard=shard, index=index, kind=truth["kind"], nfft=desc.nfft,
                source=desc.cov_src, cs_set=desc.cs_set, ports=desc.ports,
                full=truth["streams"] == truth["build_streams"],
                interfered=bool(truth["interferers"]), decisions=decisions, extra=extra)


def collect(dirs, model_only, beam_only=False):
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
            if beam_only and not desc.ports_log2:
                continue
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
    parser.add_argument("--beam-only", action="store_true", help="beam-mode occasions alone")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    jobs, missing = collect(args.dirs, args.model_only, args.beam_only)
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
            elif d["fixed"] and d["gap"] > r["nfft"]:
                wrong.append((r, d, "timing"))
        for p in r["extra"]:
            wrong.append((r, dict(preamble=p, fixed=True, float=False, w_fixed="-", w_float="-"),
                          "unsearch"))
    print(f"{'shard':>14} {'occ':>4} {'kind':>14} {'src':>3} {'set':>3} {'pre':>4} {'what':>8} "
          f"{'fixed':>6} {'float':>6} {'w fixed':>8} {'w float':>8}")
    for r, d, what in wrong:
        w_fixed = "-" if d["w_fixed"] is None else d["w_fixed"]
        print(f"{r['shard']:>14} {r['index']:4d} {r['kind']:>14} {r['source']:3d} {r['cs_set']:3d} "
              f"{d['preamble']:4d} {what:>8} {int(d['fixed']):6d} {int(d['float']):6d} "
              f"{w_fixed:>8} {d['w_float']:>8}")
    print(f"disagreements: {len(wrong)}")
    print()

    ok = not missing and not any(r["extra"] for r in results)
    groups = [("all occasions", lambda r: True),
              ("sequence source (COV_SRC 0)", lambda r: r["source"] == 0),
              ("preamble-free source (COV_SRC 1)", lambda r: r["source"] == 1)]
    groups += [(name, lambda r, s=s: r["cs_set"] == s) for s, name in enumerate(SET_NAMES)]
    groups += [("direct mode (PORTS_LOG2 0)", lambda r: r["ports"] == 0),
               ("beam mode (PORTS_LOG2 1 to 6)", lambda r: r["ports"] > 0),
               ("beam mode, 64 ports", lambda r: r["ports"] == 64),
               ("beam mode, 16 or 32 ports", lambda r: r["ports"] in (16, 32))]
    for title, member in groups:
        subset = [r for r in results if member(r)]
        if not subset and title != "all occasions":
            continue
        print(f"== {title}")
        same, total, timing_checked, timing_bad = figures(subset)
        passed = total > 0 and same >= AGREEMENT_TARGET * total and timing_bad == 0
        ok = ok and passed
        print(f"agreement target {AGREEMENT_TARGET:.0%} and timing within one sample: "
              f"{'met' if passed else 'NOT MET'}")
        print()

    print(f"{'kind':<16} {'source':>6} {'set':>3} {'ports':>5} {'occasions':>9} {'full':>5} "
          f"{'decisions':>9} {'agreement':>28}")
    for kind in sorted({r["kind"] for r in results}):
        group = [r for r in results if r["kind"] == kind]
        decisions = [d for r in group for d in r["decisions"]]
        sources = "".join(sorted({str(r["source"]) for r in group}))
        print(f"{kind:<16} {sources:>6} {group[0]['cs_set']:3d} {group[0]['ports']:5d} "
              f"{len(group):9d} "
              f"{sum(r['full'] for r in group):5d} {len(decisions):9d} "
              f"{percent(*agreement(decisions)):>28}")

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
    timing = [d["gap"] <= r["nfft"] for r in results for d in r["decisions"]
              if d["fixed"] and d["float"]]
    ghost = [d["ghost_fixed"] == d["ghost_float"] for r in results if r["cs_set"]
             for d in r["decisions"] if d["fixed"] and d["float"]]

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
    beam = [d for r in results if r["ports"] for d in r["decisions"]]
    if beam:
        same = sum(1 for d in beam if d["fixed"] == d["float_own"])
        print(f"agreement, smallest beam exponents    {percent(same, len(beam))} (information)")
    if ghost:
        print(f"ghost position equal, restricted sets  {percent(sum(ghost), len(ghost))}")

    # gain of interference rejection in the float model, a UE found within
    # DELAY_SLACK samples of its delay
    print(f"{'float model':<28} {'detection, whitened':>28} {'detection, IRC bypass':>28} "
          f"{'false alarm, whitened':>28} {'false alarm, bypass':>28}")
    labels = [("occasions with interferers", interfered), ("occasions without", clean),
              ("all occasions", every)]
    if any(d["zone"] for d in every):
        labels += [("users inside the beam grid", [d for d in every if d["zone"] == "sector"]),
                   ("users outside every beam", [d for d in every if d["zone"] == "outside"])]
    for label, group in labels:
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
