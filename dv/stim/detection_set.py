# ============================================================================
# detection_set.py : occasions of the detection set
# ============================================================================

import math

import numpy as np

from dv.model import lnt_model as lm
from dv.stim import lnt_stim as st
from dv.stim.lnt_stim import Interferer, Signal, Ue
from dv.stim.scenarios import (DETECTION_NCS, Tags, build_desc, detection_occasion,
                               detection_truth)

SPACING_HZ = {0: (15.0e3, 30.0e3), 1: (1.25e3,)}
SIMILARITY = 0.95

# disturbance case of each kind with the full stream count
FREE_CASES = {"free_wideband": "a", "free_pusch": "b", "free_neighbour": "c",
              "free_interior": "d", "free_strong": "e", "free_long": "a"}

# NCS of the restricted sets, TS 38.211 tables 6.3.3.1-5 (1.25 kHz) and 6.3.3.1-6 (5 kHz)
RESTRICTED_NCS = {
    lm.CS_TYPE_A: (15, 18, 22, 26, 32, 38, 46, 55, 68, 82, 100, 128, 158, 202, 237,
                   36, 57, 72, 81, 89, 94, 103, 112, 121, 132, 137, 152, 173, 195, 216),
    lm.CS_TYPE_B: (15, 18, 22, 26, 32, 38, 46, 55, 68, 82, 100, 118, 137,
                   36, 57, 60, 63, 65, 68, 71, 77, 81, 85, 97, 109, 122),
}
RESTRICTED_KINDS = ("rs_a_full", "rs_b_full", "rs_a_part", "rs_b_part")
MAX_OFFSET = 2.0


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


# ----------------------------------------------------------------------------
# Restricted-set occasions
# ----------------------------------------------------------------------------


def zone_count(u, ncs, cs_set):
    return len(lm.shift_plan(lm.shift_distance(u)[0], ncs, cs_set))


def restricted_spec(rng, num_streams, kind):
    """Descriptor fields of a restricted-set occasion of LRA 839.

    Full kinds run at the full stream count on 1 or 2 symbols, the others on
    1 or 2 streams or half of the build with up to 4 symbols. One root list
    in ten holds no root with a shift.
    """
    cs_set = lm.CS_TYPE_A if kind.startswith("rs_a") else lm.CS_TYPE_B
    if kind.endswith("_full"):
        streams = num_streams
    else:
        streams = int(rng.choice(sorted({1, 2, max(2, num_streams // 2)})))
    limit = min(4, 2 * num_streams // streams)
    symbols = int(rng.choice([s for s in (1, 2, 4) if s <= limit]))
    ncs = int(rng.choice(RESTRICTED_NCS[cs_set]))
    count = int(rng.integers(1, 7))
    shifted = rng.random() >= 0.1
    while True:
        roots = [int(u) for u in rng.choice(np.arange(1, 839), count, replace=False)]
        zones = sum(zone_count(u, ncs, cs_set) for u in roots)
        if (zones > 0) == shifted:
            break
    spec = dict(lra=1, kbar=int(rng.integers(0, 26)), streams=streams, symbols=symbols, ncoh=1,
                roots=roots, ncs=ncs, cs_set=cs_set, window=int(rng.choice([1, 2, 2, 3])))

    # the walk ends early, searches every zone, or runs short of PREAMBLES
    draw = rng.random()
    if zones > 1 and draw < 0.2:
        spec["preambles"] = int(rng.integers(1, min(64, zones)))
    elif draw < 0.3 or zones == 0:
        spec["preambles"] = int(rng.integers(min(64, max(zones, 1)), 65))
    if symbols * lm.FREE_BINS[1] >= 2 * streams and rng.random() < 0.2:
        spec["cov_src"] = 1
    return spec


def restricted_signal(rng, desc):
    """High-speed users in distinct searched zones, under a rank-one interferer in 40%.

    Each user has a frequency offset of up to MAX_OFFSET spacings of either
    sign, and one in three a Doppler spread across symbols.
    """
    walked, searched, _ = lm.root_walk(desc)
    zones = [(root.r, v) for root in walked for v in range(len(root.starts))][:searched]
    count = min(len(zones), int(rng.choice([0, 1, 2, 3], p=[0.1, 0.3, 0.3, 0.3])))
    low = -21.0 - 5.0 * math.log10(desc.streams * desc.groups)
    ues = []
    for i in rng.choice(len(zones), count, replace=False) if count else []:
        entry, shift = zones[int(i)]
        offset = float(rng.uniform(0.0, MAX_OFFSET)) * float(rng.choice([-1.0, 1.0]))
        spread = float(rng.uniform(0.0, 0.1)) if rng.random() < 1 / 3 else 0.0
        ues.append(Ue(root_entry=entry, shift=shift,
                      delay=float(rng.uniform(0, desc.ncs - 1.0)),
                      snr_db=float(rng.uniform(low, -4.0)), taps=int(rng.integers(1, 3)),
                      freq_error=offset, doppler_spread=spread))
    interferers = []
    if rng.random() < 0.4:
        interferers = [Interferer(float(rng.uniform(0.0, 20.0)))]
    return Signal(ues=ues, interferers=interferers, noise_rms=2.0 ** float(rng.uniform(9, 14)),
                  mantissa_bits=int(rng.choice([9, 12, 14, 16])), guard="band")


def restricted_truth(kind, desc, sig):
    walked, searched, _ = lm.root_walk(desc)
    base = {root.r: root.base for root in walked}
    ues = []
    for u in sig.ues:
        p = base[u.root_entry] + u.shift
        if p < searched:
            ues.append(dict(preamble=p, delay=u.delay, snr_db=u.snr_db, offset=u.freq_error))
    intfs = [dict(inr_db=i.inr_db, comb=i.comb) for i in sig.interferers]
    return dict(kind=kind, streams=desc.streams, ues=ues, interferers=intfs, cs_set=desc.cs_set)


def restricted_kinds(rng, count):
    """Kinds of the restricted occasions of a shard, half at the full stream count."""
    kinds = [RESTRICTED_KINDS[i % len(RESTRICTED_KINDS)] for i in range(count)]
    rng.shuffle(kinds)
    return kinds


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

    # The restricted-set occasions replace the end of the shuffled list and
    # draw from their own generator, so the other occasions are those of the
    # set without restricted sets. A third generator spreads them over the
    # shard, so that unrestricted occasions also follow restricted ones.
    restricted = int(math.floor(case.get("restricted_share", 0.0) * count + 0.5))
    rs_rng = np.random.default_rng(case["seed"] * 1000 + shard + 100_000 * sc.num_streams
                                   + 10_000_000)
    place_rng = np.random.default_rng(case["seed"] * 1000 + shard + 100_000 * sc.num_streams
                                      + 20_000_000)
    places = set(int(i) for i in place_rng.choice(count, restricted, replace=False))
    others = iter(kinds[:count - restricted])
    chosen = iter(restricted_kinds(rs_rng, restricted))
    kinds = [next(chosen) if i in places else next(others) for i in range(count)]

    tags = Tags(1)
    plans = []
    truth = []
    for i, kind in enumerate(kinds):
        if kind.startswith("rs_"):
            desc = build_desc(sc, restricted_spec(rs_rng, sc.num_streams, kind), tags.next())
            sig = restricted_signal(rs_rng, desc)
            occ = sc.push(kind, desc, sig, expect_reason=0)
            sc.send_occasion(occ)
            plans.append(occ)
            truth.append(dict(restricted_truth(kind, desc, sig), build_streams=sc.num_streams))
            if (i + 1) % 12 == 0:
                sc.wait_reports(i + 1 - 4)
            continue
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
