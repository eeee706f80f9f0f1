# ============================================================================
# detection_set.py : occasions of the detection set
# ============================================================================

import math

import numpy as np

from dv.model import lnt_model as lm
from dv.stim import lnt_stim as st
from dv.stim.lnt_stim import Signal, Ue
from dv.stim.scenarios import (DETECTION_NCS, Tags, build_desc, detection_occasion,
                               detection_truth)

SPACING_HZ = {0: (15.0e3, 30.0e3), 1: (1.25e3,)}
SIMILARITY = 0.95

# disturbance case of each kind with the full stream count
FREE_CASES = {"free_wideband": "a", "free_pusch": "b", "free_neighbour": "c",
              "free_interior": "d", "free_strong": "e", "free_long": "a"}


def free_symbols(rng, n, lra):
    """Symbol count at or above the FREE_COUNT limit for n streams."""
    limit = -(-2 * n // lm.FREE_BINS[lra])
    if lra == 1:
        return max(limit, int(rng.choice([1, 2])))
    return int(rng.choice(sorted({limit, min(12, 2 * limit), 12})))


def free_spec(rng, num_streams, kind):
    """Descriptor fields of a preamble-free occasion, and its disturbance case."""
    lra = 1 if kind in ("free_long", "free_long_one") else 0
    if kind in FREE_CASES:
        streams = num_streams
    elif kind == "free_half":
        streams = max(2, num_streams // 2)
    elif kind == "free_long_one":
        streams = 1
    else:
        streams = int(rng.choice([1, 2]))
    symbols = free_symbols(rng, streams, lra)
    if lra == 1:
        spec = dict(lra=1, kbar=int(rng.integers(0, 26)), roots=[int(rng.integers(1, 839))],
                    ncs=64, shifts=13)
    else:
        ncs = int(rng.choice(DETECTION_NCS))
        spec = dict(kbar=int(rng.integers(0, 6)), ncs=ncs, shifts=min(8, 139 // ncs),
                    roots=[int(u) for u in rng.choice(np.arange(1, 139), int(rng.integers(1, 3)),
                                                      replace=False)])
    ncoh = int(rng.choice([1, 2]))
    spec.update(streams=streams, symbols=symbols, ncoh=ncoh if symbols % ncoh == 0 else 1,
                cov_src=1)
    case = FREE_CASES.get(kind)
    if kind == "free_half":
        case = "a"
    if kind == "free_long" and rng.random() >= 0.7:
        case = None
    return spec, case


def free_signal(rng, desc, case):
    """Fading preambles with a frequency error under one disturbance case.

    Every interferer is 0 to 20 dB above the strongest preamble, and the weak
    user of case e lies 20 to 30 dB below a strong user of similar signature.
    """
    spacing = float(rng.choice(SPACING_HZ[desc.lra]))
    terms = desc.streams * desc.groups
    low = -21.0 - 5.0 * math.log10(terms)

    def user(snr, steer=None):
        return Ue(root_entry=int(rng.integers(0, len(desc.roots))),
                  shift=int(rng.integers(0, desc.shifts)),
                  delay=float(rng.uniform(0, max(1.0, desc.ncs_eff - 1.0))), snr_db=snr,
                  taps=1 if steer is not None else int(rng.integers(1, 3)),
                  freq_error=st.frequency_error(rng, spacing), steer=steer)

    count = int(rng.choice([0, 1, 2, 3], p=[0.1, 0.3, 0.3, 0.3]))
    ues = [user(float(rng.uniform(low, -4.0))) for _ in range(count)]
    interferers = []
    if case == "e":
        strong_steer, weak_steer = st.similar_steering(rng, desc.streams, SIMILARITY)
        weak = user(float(rng.uniform(low, -14.0)), weak_steer)
        ues = [weak, user(weak.snr_db + float(rng.uniform(20.0, 30.0)), strong_steer)]
    elif case is not None:
        interferers = st.case_interferers(rng, desc, case, (0.0, 20.0), spacing)
    return Signal(ues=ues, interferers=interferers, noise_rms=2.0 ** float(rng.uniform(9, 14)),
                  mantissa_bits=int(rng.choice([9, 12, 14, 16])), guard="band")


def scenario_detection(sc, case, shard):
    sc.setup(ring_size=2048)
    mix = case["mix"]
    count = case["per_shard"]
    rng = np.random.default_rng(case["seed"] * 1000 + shard + 100_000 * sc.num_streams)

    # kinds in proportion, the remainder short
    kinds = []
    for kind, weight in mix.items():
        kinds += [kind] * int(math.floor(weight * count + 0.5))
    kinds = (kinds + ["short"] * count)[:count]
    rng.shuffle(kinds)

    tags = Tags(1)
    plans = []
    truth = []
    for i, kind in enumerate(kinds):
        if kind.startswith("free_"):
            spec, disturbance = free_spec(rng, sc.num_streams, kind)
            desc = build_desc(sc, spec, tags.next())
            sig = free_signal(rng, desc, disturbance)
        else:
            desc, sig = detection_occasion(sc, rng, kind, tags.next())
        occ = sc.push(kind, desc, sig, expect_reason=0)
        sc.send_occasion(occ)
        plans.append(occ)
        truth.append(dict(detection_truth(kind, desc, sig), build_streams=sc.num_streams))
        if (i + 1) % 12 == 0:
            sc.wait_reports(i + 1 - 4)
    sc.outputs["truth.json"] = truth
    return plans
