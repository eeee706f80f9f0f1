# ============================================================================
# beam_study.py : beam domain against interference, float model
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
from dv.stim import beams as bm  # noqa: E402
from dv.stim.detection_set import place, uv_direction  # noqa: E402

CASE = Path(__file__).resolve().parent.parent / "tests" / "cases" / "beam_study.json"

# ----------------------------------------------------------------------------
# Receivers
# ----------------------------------------------------------------------------

# label, short name
RECEIVERS = (
    ("16 beams of 64 ports, IRC", "beams"),
    ("16 ports (4 x 4 sub-array), IRC", "sub-array"),
    ("64 ports, IRC (float bound)", "all ports"),
    ("16 beams of 64 ports, IRC bypass", "beams bypass"),
)


def sub_array_ports(array, columns, rows):
    """Ports of the corner sub-array of columns x rows elements."""
    return [p for p in range(array.ports) if p % array.columns < columns
            and p // array.columns < rows]


def study_desc(case, root, load, streams_log2, ports_log2):
    return lm.Descriptor(lra=0, kbar=case["kbar"], streams_log2=streams_log2,
                         symbols=case["symbols"], ncoh=case["ncoh"],
                         groups=case["symbols"] // case["ncoh"], roots=[root], ncs=case["ncs"],
                         shifts=case["shifts"], preambles=case["shifts"], window=case["window"],
                         load=load, retry_load=case["retry_load"], ports_log2=ports_log2)


def zone_ratios(desc, rows, samples, bypass=0):
    """Peak over noise floor in Q8.8 units of every zone, and the timing of every peak."""
    floors = []
    decisions, _ = fm.process_occasion(desc, rows, bypass=bypass, samples=samples, floors=floors)
    floor = floors[0]
    ratios = np.array([decisions[p][2] * 256.0 / floor if floor > 0 else math.inf
                       for p in range(desc.shifts)])
    timings = np.array([decisions[p][1] for p in range(desc.shifts)])
    return ratios, timings


def receivers(case, array, weights, sub, root, rows):
    """Zone ratios and timings of every receiver and LOAD on one occasion's port rows."""
    # the port rows are read once, and the beams formed as fm.beam_samples forms them
    desc = study_desc(case, root, 0, 4, 6)
    x = fm.port_samples(desc, rows)
    y = np.einsum("bp,psk->bsk", fm.weight_matrix(weights, desc.streams, desc.ports), x)
    beam_samples = (y, fm.stream_exponents(desc, y))
    sub_samples = (x[sub], fm.stream_exponents(desc, x[sub]))
    all_samples = (x, fm.stream_exponents(desc, x))
    out = {}
    for load in case["loads"]:
        beam_desc = study_desc(case, root, load, 4, 6)
        out[("beams", load)] = zone_ratios(beam_desc, rows, beam_samples)
        out[("sub-array", load)] = zone_ratios(study_desc(case, root, load, 4, 0), None,
                                               sub_samples)
        out[("all ports", load)] = zone_ratios(beam_desc, rows, all_samples)
    out[("beams bypass", 0)] = zone_ratios(study_desc(case, root, 0, 4, 6), rows, beam_samples,
                                           bypass=1)
    return out


# ----------------------------------------------------------------------------
# Occasions
# ----------------------------------------------------------------------------


def sector(case):
    array = bm.planar_array(case["ports"])
    directions = bm.dft_beams(array, case["beams"])
    spacing = (1.0 / (array.spacing * array.columns), 1.0 / (array.spacing * array.rows))
    weights = bm.beam_weights(array, directions)
    return array, directions, spacing, weights


def occasion_job(job):
    """Zone ratios of every receiver over a chunk of occasions of one cell."""
    case, cell, seed, count = job
    user_zone, intf_zone, level, spread = cell
    rng = np.random.default_rng(seed)
    array, directions, spacing, weights = sector(case)
    sub = sub_array_ports(array, *case["sub_array"])
    out = []
    for _ in range(count):
        root = int(rng.integers(1, 139))
        desc = study_desc(case, root, 0, 4, 6)
        users = []
        shift = int(rng.integers(0, case["shifts"]))
        delay = float(rng.uniform(0.0, case["ncs"] - case["delay_margin"]))
        if user_zone != "noise":
            azimuth, elevation = uv_direction(*place(rng, directions, spacing, user_zone))
            users.append(bm.BeamUser(shift=shift, delay=delay, snr_db=case["snr_db"],
                                     azimuth=azimuth, elevation=elevation))
        interferers = []
        if intf_zone is not None:
            azimuth, elevation = uv_direction(*place(rng, directions, spacing, intf_zone))
            interferers.append(bm.BeamInterferer(inr_db=level, azimuth=azimuth,
                                                 elevation=elevation, spread=spread,
                                                 rays=case["spread_rays"]))
        sig = bm.BeamSignal(array=array, users=users, interferers=interferers,
                            noise_rms=case["noise_rms"], mantissa_bits=case["mantissa_bits"])
        rows = bm.make_port_rows(rng, desc, sig)
        out.append((shift if users else None, delay,
                    receivers(case, array, weights, sub, root, rows)))
    return cell, out


# ----------------------------------------------------------------------------
# Decisions
# ----------------------------------------------------------------------------


def threshold_of(ratios, rate):
    """Smallest Q8.8 THRESHOLD whose share of zones above it is at most rate."""
    allowed = int(math.floor(rate * ratios.size))
    ordered = np.sort(ratios)[::-1]
    return int(math.ceil(ordered[allowed]))


def timing_gap(case, a, b):
    """Distance of two timings in units of 1/N sample, around the L x N circle."""
    span = lm.LRA_LENGTH[0] * lm.FFT_SIZE[0]
    return abs((a - b + span // 2) % span - span // 2)


def rates(case, results, key, threshold):
    """Detection within the timing limit and false alarm per zone, in percent."""
    found = sent = alarms = idle = 0
    for shift, delay, zones in results:
        ratios, timings = zones[key]
        detected = ratios > threshold
        if shift is not None:
            sent += 1
            near = timing_gap(case, int(timings[shift]), round(delay * lm.FFT_SIZE[0])) \
                <= case["timing_limit"] * lm.FFT_SIZE[0]
            found += bool(detected[shift] and near)
            alarms += int(np.count_nonzero(detected)) - int(detected[shift])
            idle += len(ratios) - 1
        else:
            alarms += int(np.count_nonzero(detected))
            idle += len(ratios)
    return (100.0 * found / sent if sent else float("nan"),
            100.0 * alarms / idle if idle else float("nan"))


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------


def cells(case):
    """(user zone, interferer zone, level, spread) of every study cell, in table order."""
    out = [("sector", None, None, 0.0)]
    for zone in case["interferer_zones"]:
        for level in case["levels"]:
            out.append(("sector", zone, level, 0.0))
    for zone, level, spread in case["extra_interferers"]:
        out.append(("sector", zone, level, spread))
    for zone, level in case["outside_user"]:
        out.append(("outside", zone, level, 0.0))
    return out


ZONE_NAMES = {"sector": "inside the grid", "outside": "outside every beam",
              "beam": "at a beam", "between": "between beams", None: "none"}


def cell_label(cell):
    user, zone, level, spread = cell
    level_text = "" if level is None else f"{level:g}"
    spread_text = f", {spread:g} degree spread" if spread else ""
    return f"| {ZONE_NAMES[user]} | {ZONE_NAMES[zone]}{spread_text} | {level_text} |"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--trials", type=int, default=None, help="occasions per study cell")
    parser.add_argument("--noise", type=int, default=None,
                        help="interferer-free occasions for the THRESHOLD table")
    parser.add_argument("--seed", type=int, default=None)
    args = parser.parse_args()
    case = json.loads(CASE.read_text())
    trials = args.trials or case["trials"]
    noise = args.noise or case["noise_occasions"]
    seed = case["seed"] if args.seed is None else args.seed
    chunk = case["chunk"]
    start = time.monotonic()

    # noise-only occasions first, then every cell, in chunks of their own seeds
    jobs = [(case, ("noise", None, None, 0.0), seed * 1_000_000 + c, min(chunk, noise - c))
            for c in range(0, noise, chunk)]
    for index, cell in enumerate(cells(case)):
        jobs += [(case, cell, seed * 1_000_000 + 100_000 * (index + 1) + c,
                  min(chunk, trials - c)) for c in range(0, trials, chunk)]
    results = {}
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for cell, out in pool.map(occasion_job, jobs):
            results.setdefault(cell, []).extend(out)
    noise_only = results.pop(("noise", None, None, 0.0))

    # THRESHOLD per receiver and LOAD on the noise-only occasions
    keys = [(name, load) for _, name in RECEIVERS[:3] for load in case["loads"]]
    keys.append(("beams bypass", 0))
    thresholds = {}
    for key in keys:
        ratios = np.concatenate([zones[key][0] for _, _, zones in noise_only])
        thresholds[key] = threshold_of(ratios, case["alarm_rate"])

    # LOAD per receiver: highest detection averaged over the cells inside the grid
    table = {key: {cell: rates(case, results[cell], key, thresholds[key]) for cell in results}
             for key in keys}
    inside = [cell for cell in cells(case) if cell[0] == "sector"]
    chosen = {"beams bypass": 0}
    for _, name in RECEIVERS[:3]:
        chosen[name] = max(case["loads"], key=lambda load: np.mean(
            [table[(name, load)][cell][0] for cell in inside]))

    print(f"Beam study: LRA 139, {case['symbols']} symbols, NCOH {case['ncoh']}, one root of "
          f"{case['shifts']} shifts at NCS {case['ncs']}, WINDOW {case['window']}, one user at "
          f"{case['snr_db']:g} dB per subcarrier and port, {case['mantissa_bits']}-bit "
          f"mantissas, {trials} occasions per cell and {noise} interferer-free ones")
    print()
    print(f"THRESHOLD (unsigned Q8.8) for {case['alarm_rate']:g} false alarms per zone on "
          f"interferer-free occasions, and mean detection in percent over the cells inside "
          f"the grid, by LOAD")
    print()
    print("| Receiver | " + " | ".join(f"LOAD {load}" for load in case["loads"]) + " |")
    print("|---|" + "---|" * len(case["loads"]))
    for label, name in RECEIVERS[:3]:
        row = []
        for load in case["loads"]:
            mean = np.mean([table[(name, load)][cell][0] for cell in inside])
            mark = " (chosen)" if load == chosen[name] else ""
            row.append(f"{thresholds[(name, load)]} ({thresholds[(name, load)] / 256:.2f}), "
                       f"{mean:.1f}{mark}")
        print(f"| {label} | " + " | ".join(row) + " |")
    print(f"| {RECEIVERS[3][0]} | THRESHOLD {thresholds[('beams bypass', 0)]} |")
    print()
    print("Detection / false alarm per zone in percent at the chosen LOAD of each receiver")
    print()
    print("| User | Interferer | dB above the user | "
          + " | ".join(f"{label} (LOAD {chosen[name]})" if name != "beams bypass" else label
                       for label, name in RECEIVERS) + " |")
    print("|---|---|---|" + "---|" * len(RECEIVERS))
    for cell in cells(case):
        row = []
        for _, name in RECEIVERS:
            found, alarm = table[(name, chosen[name])][cell]
            row.append(f"{found:.1f} / {alarm:.2f}")
        print(cell_label(cell) + " " + " | ".join(row) + " |")
    print()
    occasions = noise + trials * len(cells(case))
    print(f"beam study: {occasions} occasions, {time.monotonic() - start:.0f} s on "
          f"{args.jobs} jobs ({os.cpu_count()} cores)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
