# ============================================================================
# gain_study.py : covariance sources compared in the float model
# ============================================================================

import argparse
import copy
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

# One BLAS thread per worker, because the small solves run about 20 times
# slower when every worker starts a thread per core.
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

from dv.model import float_model as fm  # noqa: E402
from dv.model import lnt_model as lm  # noqa: E402
from dv.stim.lnt_stim import (Signal, Ue, case_interferers, frequency_error,  # noqa: E402
                              similar_steering, synthesize_band)
from dv.stim.scenarios import threshold_for  # noqa: E402

# ----------------------------------------------------------------------------
# Study grid
# ----------------------------------------------------------------------------

STREAMS_LOG2 = 4
LOADS = (64, 512, 4096, 16384)
DELAY_SLACK = 2.0
SIMILARITY = 0.95
ALARM_LIMIT = 10.0
MARGIN_POINTS = 3.0
TARGET_SNR_DB = (-30.0, -20.0)

# interferer levels in dB above the strongest target preamble
LEVELS = {"a": (20.0, 40.0), "b": (0.0, 20.0), "b+": (20.0, 40.0), "c": (10.0, 30.0),
          "d": (20.0, 40.0)}

# name, LRA field, subcarrier spacing in Hz, symbols, OFDM spacing ratio of PUSCH
CONFIGS = (
    ("139/15k", 0, 15.0e3, 12, 1),
    ("139/30k", 0, 30.0e3, 12, 1),
    ("839/1.25k", 1, 1.25e3, 2, 12),
)

CASES = ("- none", "a wideband", "b own PUSCH", "b+ own PUSCH hot", "c neighbour PRACH",
         "d interior PUSCH", "e strong user", "e+ strong, thr x4")


def descriptor(rng, lra, symbols):
    if lra == 0:
        roots = [int(u) for u in rng.choice(np.arange(1, 139), 2, replace=False)]
        desc = lm.Descriptor(lra=0, kbar=int(rng.integers(0, 6)), streams_log2=STREAMS_LOG2,
                             symbols=symbols, ncoh=1, groups=symbols, roots=roots, ncs=13,
                             shifts=8, preambles=16, window=2)
    else:
        desc = lm.Descriptor(lra=1, kbar=int(rng.integers(0, 26)), streams_log2=STREAMS_LOG2,
                             symbols=symbols, ncoh=1, groups=symbols,
                             roots=[int(rng.integers(1, 839))], ncs=64, shifts=13, preambles=13,
                             window=2)
    desc.threshold = threshold_for(desc)
    return desc


def occasion(rng, config, case):
    """Descriptor, signal, target preambles and the preamble left out of both rates."""
    _, lra, spacing, symbols, ratio = config
    desc = descriptor(rng, lra, symbols)
    picks = rng.choice(desc.preambles, 2, replace=False)

    def user(p, snr, steer=None):
        return Ue(root_entry=int(p) // desc.shifts, shift=int(p) % desc.shifts,
                  delay=float(rng.uniform(0, desc.ncs_eff - 1.0)), snr_db=snr,
                  freq_error=frequency_error(rng, spacing), steer=steer)

    ues = [user(p, float(rng.uniform(*TARGET_SNR_DB))) for p in picks[:int(rng.integers(1, 3))]]
    targets = list(ues)
    excluded = []
    interferers = []
    if case[0] in LEVELS:
        level = LEVELS[case[:2].strip()]
        interferers = case_interferers(rng, desc, case[0], level, spacing, ratio)
    elif case[0] == "e":
        strong_steer, weak_steer = similar_steering(rng, desc.streams, SIMILARITY)
        weak = user(picks[0], float(rng.uniform(*TARGET_SNR_DB)), weak_steer)
        strong = user(picks[1], weak.snr_db + float(rng.uniform(20.0, 30.0)), strong_steer)
        ues = [weak, strong]
        targets = [weak]
        excluded = [strong]
        if case[1] == "+":
            desc.threshold *= 4
    sig = Signal(ues=ues, interferers=interferers, noise_rms=1.0, guard="band")
    return desc, sig, targets, excluded


# ----------------------------------------------------------------------------
# One occasion under every source and load
# ----------------------------------------------------------------------------


def variants():
    yield "bypass", 0, 0
    for source in (0, 1):
        for load in LOADS:
            yield ("sequence" if source == 0 else "free"), source, load


def run_occasion(job):
    config, case, seed = job
    rng = np.random.default_rng(seed)
    desc, sig, targets, excluded = occasion(rng, config, case)
    full, _ = synthesize_band(rng, desc, sig)
    samples = (full, np.zeros(desc.streams, dtype=np.int64))

    def preamble(ue):
        return ue.root_entry * desc.shifts + ue.shift

    target_ids = {preamble(u): u.delay for u in targets}
    skip = {preamble(u) for u in excluded}
    out = []
    for label, source, load in variants():
        trial = copy.copy(desc)
        trial.cov_src = source
        trial.load = load
        trial.retry_load = min(2048, 16384 - load)
        floors = []
        decisions, flags = fm.process_occasion(trial, None, bypass=int(label == "bypass"),
                                               samples=samples, floors=floors)
        found = sum(1 for p, delay in target_ids.items()
                    if decisions[p][0] and abs(decisions[p][1] / desc.nfft - delay) <= DELAY_SLACK)
        idle = [p for p in decisions if p not in target_ids and p not in skip]
        alarms = sum(1 for p in idle if decisions[p][0])
        margin = [10 * math.log10(max(decisions[p][2], 1e-300) / max(floors[p // desc.shifts], 1e-300))
                  for p in skip]
        out.append(dict(label=label, load=load, found=found, sent=len(target_ids), alarms=alarms,
                        idle=len(idle), margin=margin, fallback=bool(flags & fm.FLAG_FALLBACK)))
    return config[0], case, out


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------


def tally(results):
    table = {}
    for config, case, rows in results:
        for r in rows:
            key = (config, case, r["label"], r["load"])
            t = table.setdefault(key, dict(found=0, sent=0, alarms=0, idle=0, margin=[],
                                           fallback=0))
            for field in ("found", "sent", "alarms", "idle"):
                t[field] += r[field]
            t["margin"] += r["margin"]
            t["fallback"] += r["fallback"]
    return table


def rates(t):
    return 100.0 * t["found"] / max(t["sent"], 1), 100.0 * t["alarms"] / max(t["idle"], 1)


def best_point(table, config, case, label):
    """Best detection over the loads whose false-alarm rate is within the limit."""
    best = None
    for load in LOADS:
        det, alarm = rates(table[(config, case, label, load)])
        if alarm <= ALARM_LIMIT and (best is None or det > best[0]):
            best = (det, alarm, load)
    return best


def print_table(table, occasions):
    heads = ["bypass"] + [f"seq {load}" for load in LOADS] + [f"free {load}" for load in LOADS]
    print(f"Detection / false alarm in percent, {occasions} occasions per row, 16 streams")
    print(f"{'config':<10} {'case':<18} " + " ".join(f"{h:>11}" for h in heads)
          + f" {'best seq':>17} {'best free':>17} {'winner':>9}")
    for config in [c[0] for c in CONFIGS]:
        for case in CASES:
            cells = []
            for label, _, load in variants():
                det, alarm = rates(table[(config, case, label, load)])
                cells.append(f"{det:5.1f}/{alarm:4.1f}")
            best = {label: best_point(table, config, case, label) for label in ("sequence", "free")}
            shown = [f"{b[0]:5.1f}/{b[1]:4.1f} @{b[2]:<5}" if b else "none" for b in best.values()]
            if best["sequence"] is None and best["free"] is None:
                winner = "neither"
            elif best["free"] is None:
                winner = "sequence"
            elif best["sequence"] is None:
                winner = "free"
            else:
                gap = best["free"][0] - best["sequence"][0]
                winner = "tie" if abs(gap) <= MARGIN_POINTS else ("free" if gap > 0 else "sequence")
            print(f"{config:<10} {case:<18} " + " ".join(f"{c:>11}" for c in cells)
                  + f" {shown[0]:>17} {shown[1]:>17} {winner:>9}")
    print()
    print("Strong user of case e, median peak over noise floor in dB")
    for config in [c[0] for c in CONFIGS]:
        cells = []
        for label, _, load in variants():
            t = table[(config, "e strong user", label, load)]
            cells.append(f"{np.median(t['margin']):11.1f}")
        print(f"{config:<10} {'':<18} " + " ".join(cells))
    fallbacks = sum(t["fallback"] for t in table.values())
    print(f"fallback to the identity factor: {fallbacks} of {len(table) * occasions} runs")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--occasions", type=int, default=200, choices=range(1, 1001),
                        metavar="1..1000", help="occasions per config and case")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()

    start = time.monotonic()
    jobs = []
    for c, config in enumerate(CONFIGS):
        for k, case in enumerate(CASES):
            for i in range(args.occasions):
                jobs.append((config, case, args.seed * 1_000_000 + c * 10_000 + k * 1_000 + i))
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_occasion, jobs, chunksize=2))
    print_table(tally(results), args.occasions)
    print(f"gain study: {len(jobs)} occasions, {time.monotonic() - start:.0f} s on {args.jobs} jobs "
          f"({os.cpu_count()} cores)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
