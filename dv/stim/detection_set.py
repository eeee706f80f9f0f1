# ============================================================================
# detection_set.py : occasions of the detection set
# ============================================================================

import math

import numpy as np

from dv.model import lnt_model as lm
from dv.stim import beams as bm
from dv.stim import ctx_scenarios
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


# ----------------------------------------------------------------------------
# Beam-mode occasions
# ----------------------------------------------------------------------------

# 64 ports into the 16 beams of the large build, 16 or 32 into the 4 of the small
BEAM_KINDS = {16: ("beam_64",), 4: ("beam_16", "beam_32")}
BEAM_PORTS = {"beam_64": 64, "beam_32": 32, "beam_16": 16}
BEAM_ORDERS = ("random",) * 7 + ("natural", "weakest", "strongest")
OUTSIDE_TRIES = 64


def uv_direction(u, v):
    """Azimuth and elevation in degrees of direction cosines inside the visible region."""
    elevation = math.asin(v)
    return math.degrees(math.asin(u / math.cos(elevation))), math.degrees(elevation)


def place(rng, directions, spacing, zone):
    """Direction (u, v) of a user or interferer relative to the chosen beams.

    beam is a beam direction with a jitter of an eighth of the orthogonal
    spacing, between the midpoint of two neighbouring beams, sector anywhere
    inside the box of the grid, and outside one to two orthogonal spacings
    beyond the outermost beam on one side. A direction outside the visible
    region is drawn again, and an outside direction that never fits falls back
    to the sector.
    """
    us = [d[0] for d in directions]
    vs = [d[1] for d in directions]
    du, dv = spacing
    if zone == "beam":
        u, v = directions[int(rng.integers(len(directions)))]
        return (u + float(rng.uniform(-du, du)) / 8, v + float(rng.uniform(-dv, dv)) / 8)
    if zone == "between":
        first = directions[int(rng.integers(len(directions)))]
        near = sorted(directions, key=lambda d: (d[0] - first[0]) ** 2 + (d[1] - first[1]) ** 2)
        second = near[1] if len(near) > 1 else first
        return ((first[0] + second[0]) / 2, (first[1] + second[1]) / 2)
    if zone == "outside":
        for _ in range(OUTSIDE_TRIES):
            side = float(rng.choice([-1.0, 1.0]))
            reach = float(rng.uniform(1.0, 2.0))
            if rng.random() < 0.5:
                edge = max(us) if side > 0 else min(us)
                u, v = edge + side * reach * du, float(rng.uniform(min(vs), max(vs)))
            else:
                edge = max(vs) if side > 0 else min(vs)
                u, v = float(rng.uniform(min(us), max(us))), edge + side * reach * dv
            if u * u + v * v < 0.98:
                return u, v
    return (float(rng.uniform(min(us) - du / 2, max(us) + du / 2)),
            float(rng.uniform(min(vs) - dv / 2, max(vs) + dv / 2)))


def beam_spec(rng, num_streams, kind):
    """Descriptor fields of a beam-mode occasion of the mix.

    LRA 139 on 1 to 4 symbols in 70%, B4 shape in 10% and LRA 839 on 1 or 2
    symbols in 20%. One in five that meets the FREE_COUNT rule uses the
    preamble-free source.
    """
    draw = rng.random()
    if draw < 0.2:
        symbols = int(rng.choice([1, 2]))
        spec = dict(lra=1, kbar=int(rng.integers(0, 26)), symbols=symbols,
                    ncoh=int(rng.choice([1, symbols])), roots=[int(rng.integers(1, 839))],
                    ncs=64, shifts=13)
    elif draw < 0.3:
        spec = dict(kbar=int(rng.integers(0, 6)), symbols=12, ncoh=1,
                    roots=[int(u) for u in rng.choice(np.arange(1, 139), 4, replace=False)],
                    ncs=8, shifts=16)
    else:
        symbols = int(rng.choice([1, 2, 2, 4]))
        ncs = int(rng.choice(DETECTION_NCS))
        ncoh = int(rng.choice([1, 2]))
        spec = dict(kbar=int(rng.integers(0, 6)), symbols=symbols,
                    ncoh=ncoh if symbols % ncoh == 0 else 1, ncs=ncs, shifts=min(8, 139 // ncs),
                    roots=[int(u) for u in rng.choice(np.arange(1, 139), int(rng.integers(1, 3)),
                                                      replace=False)])
    spec["preambles"] = min(64, len(spec["roots"]) * spec["shifts"])
    lra = spec.get("lra", 0)
    if spec["symbols"] * lm.FREE_BINS[lra] >= 2 * num_streams and rng.random() < 0.2:
        spec["cov_src"] = 1
    return spec


def beam_signal(rng, desc, array, directions, spacing):
    """Fading-free users and interferers at directions relative to the chosen beams.

    Users sit inside the box of the beam grid in 80% and outside every beam
    in 20%. Interferers are 0 to 20 dB above the strongest user, at a beam
    direction in 40%, between two beams in 20% and outside every beam in 40%,
    and one in three has an angular spread of 2 to 6 degrees over 4 rays.
    """
    terms = desc.ports * desc.groups
    low = -21.0 - 5.0 * math.log10(terms)
    high = -4.0 - 10.0 * math.log10(desc.ports / desc.streams)
    count = int(rng.choice([0, 1, 2, 3], p=[0.1, 0.3, 0.3, 0.3]))
    users = []
    zones = []
    for _ in range(count):
        zone = "sector" if rng.random() < 0.8 else "outside"
        azimuth, elevation = uv_direction(*place(rng, directions, spacing, zone))
        users.append(bm.BeamUser(root_entry=int(rng.integers(0, len(desc.roots))),
                                 shift=int(rng.integers(0, desc.shifts)),
                                 delay=float(rng.uniform(0, max(1.0, desc.ncs_eff - 1.0))),
                                 snr_db=float(rng.uniform(low, high)),
                                 azimuth=azimuth, elevation=elevation))
        zones.append(zone)
    interferers = []
    for _ in range(int(rng.choice([0, 1, 2], p=[0.3, 0.4, 0.3]))):
        zone = str(rng.choice(["beam", "beam", "between", "outside", "outside"]))
        azimuth, elevation = uv_direction(*place(rng, directions, spacing, zone))
        spread = float(rng.uniform(2.0, 6.0)) if rng.random() < 1 / 3 else 0.0
        interferers.append(bm.BeamInterferer(inr_db=float(rng.uniform(0.0, 20.0)),
                                             azimuth=azimuth, elevation=elevation,
                                             spread=spread))
        zones.append(zone)
    gain = float(rng.choice([0.0, 0.0, 3.0]))
    sig = bm.BeamSignal(array=array, users=users, interferers=interferers,
                        noise_rms=2.0 ** float(rng.uniform(9, 14)),
                        mantissa_bits=int(rng.choice([9, 12, 14, 16])), port_gain_db=gain)
    return sig, zones


def beam_truth(kind, desc, sig, zones, weights, order):
    """Users and interferers with their zones, the weights and the row arrival order."""
    ues = []
    for user, zone in zip(sig.users, zones):
        p = user.root_entry * desc.shifts + user.shift
        if p < desc.preambles:
            ues.append(dict(preamble=p, delay=user.delay, snr_db=user.snr_db, zone=zone))
    intfs = [dict(inr_db=i.inr_db, zone=zone, spread=i.spread)
             for i, zone in zip(sig.interferers, zones[len(sig.users):])]
    return dict(kind=kind, streams=desc.streams, ports=desc.ports, ues=ues, interferers=intfs,
                weights=[[list(w) for w in row[:desc.ports]] for row in weights[:desc.streams]],
                order=[list(key) for key in order])


class BeamSource:
    """Beam-mode occasions of one shard, drawn from a generator of their own.

    Each occasion writes a weight set of its own, the two sets in turn, and
    waits first for the reports of the occasions that still hold the set.
    The scenario generator is swapped for the source's own while the beats
    are drawn, so the direct-mode occasions keep their samples and gaps.
    """

    def __init__(self, sc, rng):
        self.sc = sc
        self.rng = rng
        self.wset = 1

    def release(self, wset):
        entries = self.sc.block.entries
        holders = [i for i, e in enumerate(entries) if e.lock and e.desc.wset == wset]
        if holders:
            self.sc.wait_reports(holders[-1] + 1)

    def occasion(self, kind, tag):
        sc = self.sc
        rng = self.rng
        self.wset ^= 1
        ports = BEAM_PORTS[kind]
        array = bm.planar_array(ports)
        oversample = int(rng.choice([1, 1, 2]))
        azimuth = float(rng.uniform(-20.0, 20.0))
        elevation = float(rng.uniform(-5.0, 5.0))
        directions = bm.dft_beams(array, sc.num_streams, azimuth, elevation, oversample)
        spacing = (1.0 / (array.spacing * array.columns), 1.0 / (array.spacing * array.rows))
        scale = float(rng.choice([1.0, 1.0, 1.0, 2.0])) / math.sqrt(ports)
        weights = bm.beam_weights(array, directions, scale)

        self.release(self.wset)
        sc.write_weights(self.wset, weights, ports)
        desc = bm.beam_desc(sc.num_streams, tag, ports, sc.num_streams, self.wset,
                            **beam_spec(rng, sc.num_streams, kind))
        sig, zones = beam_signal(rng, desc, array, directions, spacing)
        rows = bm.make_port_rows(rng, desc, sig)
        occ = sc.push(kind, desc, sig, rows=rows, expect_reason=0)
        ordered = bm.row_order(rng, rows, str(rng.choice(BEAM_ORDERS)))
        saved = sc.rng
        sc.rng = rng
        sc.send([[data, tuser | (sc.ctx << 22), last]
                 for data, tuser, last in bm.port_beats(desc, ordered)])
        sc.rng = saved
        truth = beam_truth(kind, desc, sig, zones, occ.entry.weights, [k for k, _ in ordered])
        return occ, truth


def beam_kinds(rng, num_streams, count):
    kinds = BEAM_KINDS[num_streams]
    return [kinds[i % len(kinds)] for i in rng.permutation(count)]


def scenario_detection(sc, case, shard):
    # occasion i belongs to context i mod 4, so every draw is unchanged
    ctx_scenarios.ctx_setup(sc, ring_size=2048)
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
    # draw from their own generator, and the beam-mode occasions are placed
    # at random among the others from a generator of their own, so the direct
    # occasions of the mix are the first ones of the set without them. A third
    # generator spreads the restricted occasions over the shard, so that
    # unrestricted occasions also follow restricted ones.
    restricted = int(math.floor(case.get("restricted_share", 0.0) * count + 0.5))
    beam = int(math.floor(case.get("beam_share", 0.0) * count + 0.5))
    base = case["seed"] * 1000 + shard + 100_000 * sc.num_streams
    rs_rng = np.random.default_rng(base + 10_000_000)
    beam_rng = np.random.default_rng(base + 20_000_000)
    place_rng = np.random.default_rng(base + 30_000_000)
    others = kinds[:count - restricted - beam]
    places = sorted(int(k) for k in beam_rng.choice(count - restricted, beam, replace=False))
    for index, kind in zip(places, beam_kinds(beam_rng, sc.num_streams, beam)):
        others.insert(index, kind)
    spread = set(int(i) for i in place_rng.choice(count, restricted, replace=False))
    unrestricted = iter(others)
    chosen = iter(restricted_kinds(rs_rng, restricted))
    kinds = [next(chosen) if i in spread else next(unrestricted) for i in range(count)]

    tags = Tags(1)
    beams = BeamSource(sc, beam_rng)
    plans = []
    truth = []
    for i, kind in enumerate(kinds):
        sc.use(i % lm.NUM_CONTEXTS)
        if kind.startswith("beam_"):
            occ, occ_truth = beams.occasion(kind, tags.next())
            plans.append(occ)
            truth.append(dict(occ_truth, build_streams=sc.num_streams))
            if (i + 1) % 12 == 0:
                sc.wait_reports(i + 1 - 4)
            continue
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
    for i, item in enumerate(truth):
        item["context"] = i % lm.NUM_CONTEXTS
    sc.outputs["truth.json"] = truth
    return plans
