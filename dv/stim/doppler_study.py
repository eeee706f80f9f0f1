# ============================================================================
# doppler_study.py : restricted sets against frequency offset, float model
# ============================================================================

import argparse
import json
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

# One BLAS thread per worker, because the small solves run about 20 times
# slower when every worker starts a thread per core.
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

from dv.model import float_model as fm  # noqa: E402
from dv.model import lnt_model as lm  # noqa: E402

CASE = Path(__file__).resolve().parent.parent / "tests" / "cases" / "doppler_study.json"

# ----------------------------------------------------------------------------
# Study grid
# ----------------------------------------------------------------------------

LENGTH = 839
NFFT = 1024
ROW = 864
GRID = 2048
GRID_BASE = (GRID - ROW) // 2

# label, CS_SET, combined metric
VARIANTS = (
    ("unrestricted", 0, False),
    ("A main", 1, False),
    ("B main", 2, False),
    ("A combined", 1, True),
    ("B combined", 2, True),
)

# NCS values of TS 38.211 tables 6.3.3.1-5 and 6.3.3.1-6
STANDARD_NCS = {
    "1.25 kHz": {1: (15, 18, 22, 26, 32, 38, 46, 55, 68, 82, 100, 128, 158, 202, 237),
                 2: (15, 18, 22, 26, 32, 38, 46, 55, 68, 82, 100, 118, 137)},
    "5 kHz": {1: (36, 57, 72, 81, 89, 94, 103, 112, 121, 132, 137, 152, 173, 195, 216, 237),
              2: (36, 57, 60, 63, 65, 68, 71, 77, 81, 85, 97, 109, 122, 137)},
}


def load_case(spacing=None):
    """Study parameters, with the NCS and offset scale of one subcarrier spacing merged in."""
    case = json.loads(CASE.read_text())
    spacing = spacing or case["spacing"]
    case.update(case["spacings"][spacing], spacing=spacing)
    return case


# ----------------------------------------------------------------------------
# Shift plan against the bit-accurate model
# ----------------------------------------------------------------------------


def check_plans():
    """Plans of the float model and of lnt_model for every du, set and NCS from 15 to 839.

    Returns the differing (set, NCS, du) triples, with the standard NCS values
    counted apart.
    """
    standard = {(s, ncs) for table in STANDARD_NCS.values() for s, values in table.items()
                for ncs in values}
    differ = []
    for cs_set in (1, 2):
        for ncs in range(lm.RESTRICTED_NCS_MIN, LENGTH + 1):
            for du in range(1, LENGTH // 2 + 1):
                if fm.plan_starts(du, ncs, cs_set) != lm.shift_plan(du, ncs, cs_set):
                    differ.append((cs_set, ncs, du, (cs_set, ncs) in standard))
    return differ, len(standard)


# ----------------------------------------------------------------------------
# Occasions
# ----------------------------------------------------------------------------


def make_desc(case, variant, streams, symbols, root, load=None):
    _, cs_set, _ = VARIANTS[variant]
    ncs = case["ncs"][str(cs_set)]
    desc = lm.Descriptor(lra=1, kbar=case["kbar"], streams_log2=streams.bit_length() - 1,
                         symbols=symbols, ncoh=1, groups=symbols, roots=[root], ncs=ncs,
                         shifts=LENGTH // ncs if cs_set == 0 else 1, window=case["window"],
                         load=case["load"] if load is None else load,
                         retry_load=case["retry_load"], cs_set=cs_set)
    return desc


def zone_starts(desc):
    """Walked root of a one-root occasion, with the unrestricted starts for CS_SET 0."""
    u = desc.roots[0]
    du, sign = fm.root_distance(u, LENGTH)
    if desc.cs_set:
        starts = fm.plan_starts(du, desc.ncs, desc.cs_set, LENGTH)
    else:
        starts = [v * desc.ncs for v in range(desc.shifts)]
    desc.preambles = max(1, len(starts))
    return dict(r=0, u=u, du=du, sign=sign, starts=starts, base=0)


def usable_roots(case, cs_set):
    ncs = case["ncs"][str(cs_set)]
    if cs_set == 0:
        return list(range(1, LENGTH))
    return [u for u in range(1, LENGTH) if fm.plan_starts(fm.root_distance(u)[0], ncs, cs_set)]


def noise(rng, shape):
    return (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)


def offset_spectra(base, offsets, symbols):
    """Row spectra (paths, symbols, row) of one symbol spectrum under per-path offsets.

    The preamble repeats without a cyclic prefix between its symbols, so the
    phase of an offset runs on from one symbol to the next.
    """
    grid = np.zeros(GRID, dtype=complex)
    grid[GRID_BASE:GRID_BASE + ROW] = base
    wave = np.fft.ifft(grid)
    sample = np.arange(GRID) / GRID + np.arange(symbols)[:, None]
    ramp = np.exp(2j * np.pi * np.asarray(offsets)[:, None, None] * sample[None])
    return np.fft.fft(wave[None, None] * ramp, axis=-1)[..., GRID_BASE:GRID_BASE + ROW]


def user_rows(rng, case, desc, start, delay, offset):
    """Rows of a Rayleigh user whose paths spread around one frequency offset."""
    k = np.arange(LENGTH)
    base = np.zeros(ROW, dtype=complex)
    base[desc.kbar:desc.kbar + LENGTH] = fm.zc_exact(desc.roots[0], LENGTH) \
        * np.exp(2j * np.pi * k * (start - delay) / LENGTH)
    paths = case["paths"]
    angles = 2 * np.pi * (np.arange(paths) + rng.uniform()) / paths
    spread = case["spread"] * case["offset_scale"]
    spectra = offset_spectra(base, offset + spread * np.cos(angles), desc.symbols)
    gains = noise(rng, (paths, desc.streams)) / math.sqrt(paths)
    return np.einsum("pa,psr->asr", gains, spectra)


def interferer_rows(rng, case, desc):
    amp = 10.0 ** (case["interferer_db"] / 20.0)
    steer = noise(rng, desc.streams)
    return amp * steer[:, None, None] * noise(rng, (desc.symbols, ROW))[None]


def zone_ratios(zones):
    """THRESHOLD at which each zone would just not be detected, in Q8.8 units."""
    return np.array([z["metric"] * z["n_out"] * 256 / (z["terms"] * z["noise"]) if z["noise"] > 0
                     else math.inf for z in zones])


def whitened(desc, rows):
    samples = (rows, np.zeros(desc.streams, dtype=np.int64))
    return fm.whiten_occasion(desc, samples, 0)[0]


# ----------------------------------------------------------------------------
# THRESHOLD table from noise-only occasions
# ----------------------------------------------------------------------------


def noise_job(job):
    """Zone ratios of every variant on noise-only occasions of one shape.

    With a LOAD given, the occasions also hold the rank-one interferer and are
    whitened with that LOAD.
    """
    case, streams, symbols, seed, occasions = job[:5]
    load = job[5] if len(job) > 5 else None
    rng = np.random.default_rng(seed)
    roots = {s: usable_roots(case, s) for s in (0, 1, 2)}
    ratios = {v: [] for v in range(len(VARIANTS))}
    for _ in range(occasions):
        rows = noise(rng, (streams, symbols, ROW))
        if load is not None:
            rows += interferer_rows(rng, case, make_desc(case, 0, streams, symbols, 1))
        white = whitened(make_desc(case, 0, streams, symbols, 1, load), rows)
        for cs_set in (0, 1, 2):
            for _ in range(case["noise_roots"][str(cs_set)]):
                u = int(rng.choice(roots[cs_set]))
                desc = make_desc(case, cs_set, streams, symbols, u, load)
                root = zone_starts(desc)
                profile = fm.root_profile(desc, white, u)
                for v, (_, vset, combine) in enumerate(VARIANTS):
                    if vset == cs_set:
                        zones = fm.restricted_zones(desc, profile, root, combine)
                        ratios[v].append(zone_ratios(zones))
    return streams, symbols, load, {v: np.concatenate(r) for v, r in ratios.items()}


def threshold_of(ratios, rate):
    """Smallest Q8.8 THRESHOLD whose share of zones above it is at most rate."""
    allowed = int(math.floor(rate * ratios.size))
    ordered = np.sort(ratios)[::-1]
    return int(math.ceil(ordered[allowed]))


# ----------------------------------------------------------------------------
# Detection against frequency offset
# ----------------------------------------------------------------------------


def study_job(job):
    """Detection, timing error and false alarms of the variants of one synthesized set."""
    case, streams, symbols, cs_set, offset, interfered, thresholds, seed, trials, load = job
    rng = np.random.default_rng(seed)
    roots = usable_roots(case, cs_set)
    variants = [v for v, (_, vset, _) in enumerate(VARIANTS) if vset == cs_set]
    snr_db = case["snr_db"] - 5.0 * math.log10(streams * symbols)
    shifted = offset * case["offset_scale"]
    counts = {v: dict(found=0, timing=0, alarms=0, idle=0) for v in variants}
    for _ in range(trials):
        u = int(rng.choice(roots))
        desc = make_desc(case, variants[0], streams, symbols, u, load)
        root = zone_starts(desc)
        zone = int(rng.integers(len(root["starts"])))
        delay = float(rng.uniform(0.0, desc.ncs - case["delay_margin"]))
        rows = noise(rng, (streams, symbols, ROW))
        rows += 10.0 ** (snr_db / 20.0) * user_rows(rng, case, desc, root["starts"][zone], delay,
                                                    shifted)
        if interfered:
            rows += interferer_rows(rng, case, desc)
        white = whitened(desc, rows)
        profile = fm.root_profile(desc, white, u)
        for v in variants:
            zones = fm.restricted_zones(desc, profile, root, VARIANTS[v][2])
            detected = zone_ratios(zones) > thresholds[v]
            c = counts[v]
            if detected[zone]:
                c["found"] += 1
                error = (zones[zone]["timing"] / NFFT - delay + LENGTH / 2) % LENGTH - LENGTH / 2
                c["timing"] += abs(error) > case["timing_limit"]
            c["alarms"] += int(np.count_nonzero(detected)) - int(detected[zone])
            c["idle"] += len(zones) - 1
    return (streams, symbols, offset, interfered), counts


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------


def shapes(case):
    return [tuple(s) for s in case["shapes"]]


def print_thresholds(case, table, counts):
    print(f"THRESHOLD (unsigned Q8.8) for a false-alarm rate of {case['alarm_rate']:g} per zone "
          f"on noise-only occasions, LRA 839 at {case['spacing']}, NCS {case['ncs']['0']} / "
          f"{case['ncs']['1']} / "
          f"{case['ncs']['2']} (unrestricted / A / B), WINDOW {case['window']}")
    print()
    print("| Set | " + " | ".join(f"{n} streams, {s} sym" for n, s in shapes(case)) + " |")
    print("|---|" + "---|" * len(shapes(case)))
    for v, (label, _, _) in enumerate(VARIANTS):
        cells = [f"{table[(n, s, v)]} ({table[(n, s, v)] / 256:.2f})" for n, s in shapes(case)]
        print(f"| {label} | " + " | ".join(cells) + " |")
    print()
    print("Noise-only zones behind each entry, fewest over the shapes: "
          + ", ".join(f"{VARIANTS[v][0]} {counts[v]:,}" for v in range(len(VARIANTS))))
    print()


def percent(part, whole):
    return 100.0 * part / whole if whole else float("nan")


def alarm_rate(ratios, threshold):
    return np.count_nonzero(ratios > threshold) / ratios.size if ratios.size else math.nan


def choose_loads(case, table, alarms):
    """LOAD of the interferer occasions of every shape by the rule of the case file.

    The heaviest LOAD of the list whose interferer-only false-alarm rate per
    zone stays at or below alarm_rate in every variant is taken, and the
    lightest of the list where none does.
    """
    loads = sorted(case["load_list"], reverse=True)
    chosen = {}
    for n, s in shapes(case):
        passing = [load for load in loads
                   if all(alarm_rate(alarms[(n, s, load, v)], table[(n, s, v)])
                          <= case["alarm_rate"] for v in range(len(VARIANTS)))]
        chosen[(n, s)] = passing[0] if passing else loads[-1]
    return chosen


def print_loads(case, table, alarms, chosen, occasions):
    print(f"False alarm in percent per zone of interferer-only occasions ({occasions} per "
          f"shape and LOAD, rank one, {case['interferer_db']:g} dB above the noise) at the "
          f"THRESHOLD table, per LOAD, with the LOAD taken for the study (*)")
    print()
    print("| Streams x symbols | LOAD | " + " | ".join(v[0] for v in VARIANTS) + " |")
    print("|---|---|" + "---|" * len(VARIANTS))
    for n, s in shapes(case):
        for load in sorted(case["load_list"], reverse=True):
            cells = [f"{100.0 * alarm_rate(alarms[(n, s, load, v)], table[(n, s, v)]):.3f}"
                     for v in range(len(VARIANTS))]
            mark = " *" if chosen[(n, s)] == load else ""
            print(f"| {n} x {s} | {load}{mark} | " + " | ".join(cells) + " |")
    print()


def print_study(case, results, trials, parts=(False, True), loads=None):
    offsets = case["offsets"]
    scale = case["offset_scale"]
    print(f"Detection / timing error / false alarm in percent against the frequency offset in "
          f"1.25 kHz spacings (x {scale:g} in spacings of {case['spacing']}), {trials} occasions "
          f"per cell, one user at {case['snr_db']:g} - 5 log10(streams x symbols) dB per "
          f"subcarrier and stream, Doppler spread +-{case['spread']:g} of 1.25 kHz, timing "
          f"error above {case['timing_limit']:g} sample")
    for interfered in parts:
        title = (f"with a rank-one interferer {case['interferer_db']:g} dB above the noise, "
                 f"LOAD by the rule of the case file"
                 if interfered else f"without interferer, LOAD {case['load']}")
        print()
        print(f"== {title}")
        print()
        print("| Streams x symbols | Set | " + " | ".join(f"{e:g}" for e in offsets) + " |")
        print("|---|---|" + "---|" * len(offsets))
        for n, s in shapes(case):
            for v, (label, _, _) in enumerate(VARIANTS):
                cells = []
                for e in offsets:
                    c = results[(n, s, e, interfered)][v]
                    cells.append(f"{percent(c['found'], trials):.1f} / "
                                 f"{percent(c['timing'], max(c['found'], 1)):.1f} / "
                                 f"{percent(c['alarms'], c['idle']):.2f}")
                shape = f"{n} x {s}" if not interfered else f"{n} x {s}, LOAD {loads[(n, s)]}"
                print(f"| {shape} | {label} | " + " | ".join(cells) + " |")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--trials", type=int, default=None, help="occasions per study cell")
    parser.add_argument("--noise", type=int, default=None,
                        help="noise-only occasions per shape for the THRESHOLD table")
    parser.add_argument("--alarm", type=int, default=None,
                        help="interferer-only occasions per shape and LOAD for the LOAD rule")
    parser.add_argument("--seed", type=int, default=None)
    parser.add_argument("--spacing", default=None, help="subcarrier spacing of the case file, "
                        "1.25k by default or 5k with the same Doppler in Hz")
    parser.add_argument("--skip-plan-check", action="store_true")
    parser.add_argument("--plan-check-only", action="store_true")
    parser.add_argument("--table-from-case", action="store_true",
                        help="take the THRESHOLD table of the case file instead of the "
                        "noise-only occasions")
    parser.add_argument("--interferer-only", action="store_true",
                        help="study only the occasions with the interferer, after the "
                        "THRESHOLD table and the LOAD rule")
    args = parser.parse_args()
    case = load_case(args.spacing)
    trials = args.trials or case["trials"]
    occasions = args.noise or case["noise_occasions"]
    alarm_occasions = args.alarm or case["alarm_occasions"]
    parts = (True,) if args.interferer_only else (False, True)
    seed = case["seed"] if args.seed is None else args.seed
    start = time.monotonic()

    if not args.skip_plan_check:
        differ, standard = check_plans()
        print(f"shift plan of the float model against lnt_model.shift_plan, types A and B, "
              f"du 1 to 419, NCS 15 to 839 ({standard} standard values): "
              f"{len(differ)} differences, {sum(d[3] for d in differ)} at standard NCS")
        for cs_set, ncs, du, _ in differ[:20]:
            print(f"  set {cs_set} NCS {ncs} du {du}: float {fm.plan_starts(du, ncs, cs_set)} "
                  f"model {lm.shift_plan(du, ncs, cs_set)}")
        print()
        if args.plan_check_only:
            return 1 if differ else 0

    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        # THRESHOLD table on noise-only occasions and interferer-only ratios per LOAD
        chunk = case["noise_chunk"]
        jobs = []
        for i, (n, s) in enumerate(shapes(case)):
            for c in range(0 if not args.table_from_case else occasions, occasions, chunk):
                jobs.append((case, n, s, seed * 1_000_000 + i * 10_000 + c,
                             min(chunk, occasions - c)))
            for load in case["load_list"]:
                for c in range(0, alarm_occasions, chunk):
                    jobs.append((case, n, s, seed * 1_000_000 + 700_000 + i * 10_000 + c,
                                 min(chunk, alarm_occasions - c), load))
        merged = {}
        for n, s, load, ratios in pool.map(noise_job, jobs):
            for v, r in ratios.items():
                merged.setdefault((n, s, load, v), []).append(r)
        table = {}
        counts = {}
        alarms = {}
        for (n, s, load, v), pieces in merged.items():
            ratios = np.concatenate(pieces)
            if load is None:
                table[(n, s, v)] = threshold_of(ratios, case["alarm_rate"])
                counts[v] = min(counts.get(v, ratios.size), ratios.size)
            else:
                alarms[(n, s, load, v)] = ratios
        if args.table_from_case:
            table = {(n, s, v): value for (n, s), values in
                     zip(shapes(case), zip(*case["thresholds"].values())) for v, value in
                     enumerate(values)}
            print("THRESHOLD table of the case file, from the noise-only occasions of make doppler")
        else:
            print_thresholds(case, table, counts)
        loads = choose_loads(case, table, alarms)
        print_loads(case, table, alarms, loads, alarm_occasions)
        print(f"THRESHOLD table and LOAD rule: {time.monotonic() - start:.0f} s")
        print()

        # study
        jobs = []
        index = 0
        for n, s in shapes(case):
            thresholds = {v: table[(n, s, v)] for v in range(len(VARIANTS))}
            for e in case["offsets"]:
                for interfered in (False, True):
                    for cs_set in (0, 1, 2):
                        index += 1
                        if interfered not in parts:
                            continue
                        load = loads[(n, s)] if interfered else case["load"]
                        jobs.append((case, n, s, cs_set, e, interfered, thresholds,
                                     seed * 1_000_000 + 500_000 + index, trials, load))
        results = {}
        for key, counts_of in pool.map(study_job, jobs):
            results.setdefault(key, {}).update(counts_of)
    print_study(case, results, trials, parts, loads)
    print()
    print(f"doppler study: {len(jobs) * trials} study occasions, "
          f"{0 if args.table_from_case else len(shapes(case)) * occasions} noise-only "
          f"occasions and "
          f"{len(shapes(case)) * len(case['load_list']) * alarm_occasions} interferer-only "
          f"occasions, "
          f"{time.monotonic() - start:.0f} s on {args.jobs} jobs ({os.cpu_count()} cores)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
