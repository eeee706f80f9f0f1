#!/usr/bin/env python3
# ============================================================================
# det_model.py : detector reference model and stimulus generator
# ============================================================================
"""Bit-exact model of the power delay profile, zone scan and report records.

Writes a stimulus file (jobs, transform beats, flush events) and the expected
record stream for the detector testbench.
"""

import argparse
import os
import random
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import lnt_model  # noqa: E402

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
LRA = {0: 139, 1: 839}
NFFT = {0: 256, 1: 1024}
PDP_LIMIT = 1 << 43
FLAG_RESERVED = 1 << 4
XF_MIN = -(1 << 17)
XF_MAX = (1 << 17) - 1
ST_OK = 0
ST_MISSING_DATA = 1
ST_ROW_DUP = 4
ST_TIMEOUT = 8
ST_ABORTED = 9
CS_TYPE_A = 1
CS_TYPE_B = 2
PLAN_ROOT = 0
PLAN_ZONE = 1
PLAN_END = 2
# Reset raised at a plan item: kill of the job of the item, kill of another
# job, or entry of the job of the item while the context resets
RESET_OWN = 0
RESET_OTHER = 1
RESET_ENTER = 2
# Reset delays of the sweep in cycles after the first beat of the killed job,
# around the second bank open and first scan start, and around the end of the
# first scan, where the third root opens its bank as the second scan starts
SWEEP_DELAYS = list(range(60, 80)) + list(range(418, 442))
SWEEP_RS_DELAYS = list(range(893, 917))
# Delays of a reset kill that meets an abort, spread over the whole
# accumulation of the killed job
SWEEP_PAIR_DELAYS = list(range(0, 500, 25))
SWEEP_RS_PAIR_DELAYS = list(range(0, 1200, 40))


# ----------------------------------------------------------------------------
# Arithmetic
# ----------------------------------------------------------------------------
def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def bit_length(value):
    return int(value).bit_length()


def power_fields(value):
    exp = max(0, bit_length(value) - 24) if value > 0 else 0
    return value >> exp, exp


def transform_power(data, exp, exp_max):
    """data: complex int array as (re, im) int64 arrays."""
    re, im = data
    square = re * re + im * im
    shift = 2 * (exp_max - exp)
    if shift == 0:
        return square
    return (square + (1 << (shift - 1))) >> shift


def zone_members(n_fft, length, ncs_prime, shift):
    span = ncs_prime * n_fft
    period = length * n_fft
    members = []
    for n in range(n_fft):
        timing = (n * length + shift * span) % period
        if timing < span:
            members.append((n, timing))
    return members


def scan_root(profile, job, root_index):
    """Returns the zone records of one root, each as a dict, with the root's
    noise sum and noise bin count."""
    lra = job["lra"]
    length, n_fft = LRA[lra], NFFT[lra]
    ncs_prime = length if job["ncs"] == 0 else job["ncs"]
    peaks = []
    for shift in range(job["shifts"]):
        best = None
        for n, timing in zone_members(n_fft, length, ncs_prime, shift):
            key = (int(profile[n]), -timing)
            if best is None or key > best[0]:
                best = (key, n, timing)
        peaks.append((best[1], best[2], int(profile[best[1]])))
    window = set()
    for n, _, _ in peaks:
        for d in range(-job["window"], job["window"] + 1):
            window.add((n + d) % n_fft)
    noise = sum(int(profile[n]) for n in range(n_fft) if n not in window)
    count = n_fft - len(window)
    records = []
    for shift, (_, timing, power) in enumerate(peaks):
        preamble = root_index * job["shifts"] + shift
        if preamble >= job["preambles"]:
            continue
        detected = power * count * 256 > job["threshold"] * noise
        records.append({
            "preamble": preamble,
            "root": root_index,
            "shift": shift,
            "timing": timing,
            "count": count,
            "power": power,
            "noise": noise,
            "detected": detected,
        })
    return records, noise, count


# ----------------------------------------------------------------------------
# Record formats
# ----------------------------------------------------------------------------
def header_record(job, count, noise_sum=0, noise_bins=0):
    status = job["status"]
    word = 1 | (status << 4) | (job["tag"] << 8) | (job["seq"] << 16)
    word |= job["sat_count"] << 48
    if status == ST_OK:
        if noise_sum >= 1 << 59 or noise_bins >= 1 << 16:
            raise ValueError("occasion noise figure of tag %d out of range" % job["tag"])
        flags = job["flags"] & ~FLAG_RESERVED
        mant, exp = power_fields(noise_sum)
        word |= count << 32
        word |= flags << 40
        word |= (job["rdd_exp"] & 0xFF) << 64
        word |= job["wmax"] << 72
        word |= job["cov_src"] << 77
        word |= mant << 80
        word |= exp << 104
        word |= noise_bins << 112
    return word


def detection_record(rec):
    pm, pe = power_fields(rec["power"])
    sm, se = power_fields(rec["noise"])
    word = 2 | (rec["preamble"] << 8) | (rec["root"] << 16) | (rec["shift"] << 24)
    word |= rec["timing"] << 32
    word |= rec["count"] << 52
    word |= pm << 64
    word |= pe << 88
    word |= sm << 96
    word |= se << 120
    return word


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
class Builder:
    def __init__(self, seed, lanes):
        self.rng = random.Random(seed)
        self.nrng = np.random.default_rng(seed)
        self.lanes = lanes
        self.jobs = []
        self.hold = None
        self.full_waits = None

    def job(self, **kw):
        job = {
            "tag": len(self.jobs) * 7 + 3,
            "seq": len(self.jobs) + 100,
            "lra": 0,
            "ncs": 13,
            "shifts": 8,
            "preambles": 64,
            "threshold": None,
            "window": 2,
            "status": ST_OK,
            "flags": self.rng.randrange(64),
            "sat_count": self.rng.randrange(1 << 16),
            "rdd_exp": self.rng.randrange(-20, 20),
            "wmax": self.rng.randrange(4, 28),
            "cov_src": len(self.jobs) % 2,
            "roots": [],
            "flush": None,
            "leftover_delay": 0,
            "hold": 0,
            "cs_set": 0,
            "root_list": [],
            "plan_hold": None,
            "late": 0,
            "after_reports": 0,
            "flush_wait": None,
            "flush_at_header": 0,
            "reset": None,
            "reset_end": None,
            "reset_at_header": False,
            "silent": False,
            "reset_hold": 0,
            "sweep": None,
            "sweep_abort": False,
            "hold_report": 0,
            "plan_lead": 0,
            "plan_reset": None,
        }
        job.update(kw)
        self.jobs.append(job)
        return job

    def root(self, job, pairs=2, peaks=(), noise=300, deltas=(0, 0, 1, 2)):
        """peaks: list of (bin, re, im) added to every transform."""
        n_fft = NFFT[job["lra"]]
        transforms = []
        for _ in range(pairs):
            lanes = []
            lane_count = self.lanes
            lane1_valid = 1
            if self.lanes == 2 and job.get("single_stream"):
                lane1_valid = 0
            for lane in range(lane_count):
                re = self.nrng.integers(-noise, noise + 1, n_fft).astype(np.int64)
                im = self.nrng.integers(-noise, noise + 1, n_fft).astype(np.int64)
                for n, pr, pi in peaks:
                    re[n] = pr
                    im[n] = pi
                exp = max(0, job["wmax"] - self.rng.choice(deltas))
                lanes.append(((re, im), exp))
            transforms.append((lanes, lane1_valid))
        job["roots"].append(transforms)

    def walk(self, job):
        """Root walk of a restricted job: (correlated roots, searched, short)."""
        walked = []
        base = 0
        for r, u in enumerate(job["root_list"]):
            du, sign = lnt_model.shift_distance(u)
            starts = lnt_model.shift_plan(du, job["ncs"], job["cs_set"])
            if starts:
                walked.append({"r": r, "u": u, "du": du, "sign": sign, "starts": starts,
                               "base": base})
            base += len(starts)
            if base >= job["preambles"]:
                break
        return walked, min(job["preambles"], base), int(base < job["preambles"])

    def restricted_job(self, roots, ncs, cs_set, preambles=64, window=2, **kw):
        """A restricted job over the physical roots `roots`; the transforms of
        its correlated roots are added by the caller through rs_root()."""
        job = self.job(lra=1, ncs=ncs, shifts=1, preambles=preambles, window=window,
                       cs_set=cs_set, root_list=list(roots), **kw)
        job["walk"] = self.walk(job)
        return job

    def rs_root(self, job, index, pairs=1, peaks=(), noise=300, deltas=(0, 0, 1, 2)):
        """Transforms of the index-th correlated root."""
        assert index == len(job["roots"])
        self.root(job, pairs=pairs, peaks=peaks, noise=noise, deltas=deltas)

    def rs_desc(self, job):
        return SimpleNamespace(length=839, nfft=1024, ncs=job["ncs"], cs_set=job["cs_set"],
                               window=job["window"], preambles=job["preambles"],
                               threshold=job["threshold"])

    def rs_scan(self, job, index, transforms, ties=None):
        walked = job["walk"][0][index]
        return lnt_model.detect_root_restricted(
            self.rs_desc(job), self.profile(job, transforms), walked["r"], walked["du"],
            walked["sign"], walked["starts"], walked["base"], ties)

    # ------------------------------------------------------------------------
    # Model
    # ------------------------------------------------------------------------
    def profile(self, job, transforms):
        n_fft = NFFT[job["lra"]]
        acc = np.zeros(n_fft, dtype=object)
        for lanes, lane1_valid in transforms:
            for index, (data, exp) in enumerate(lanes):
                if index == 1 and not lane1_valid:
                    continue
                acc = acc + transform_power(data, exp, job["wmax"]).astype(object)
        if any(int(v) >= PDP_LIMIT for v in acc):
            raise ValueError("profile of tag %d passes 2^43" % job["tag"])
        return acc

    def auto_threshold(self, job):
        ratios = []
        if job["cs_set"]:
            terms = 5 if job["cs_set"] == CS_TYPE_B else 3
            job["threshold"] = 0
            for index, transforms in enumerate(job["roots"]):
                for d in self.rs_scan(job, index, transforms)[0]:
                    if d.noise > 0:
                        ratios.append(d.peak * d.n_out * 256 // (terms * d.noise))
            job["threshold"] = None
            if not ratios:
                return 256
            ratios.sort()
            pick = ratios[self.rng.randrange(len(ratios))]
            return max(0, min(0xFFFF, pick + self.rng.choice((0, 0, 1))))
        for root_index, transforms in enumerate(job["roots"]):
            profile = self.profile(job, transforms)
            probe = dict(job, threshold=0)
            for rec in scan_root(profile, probe, root_index)[0]:
                if rec["noise"] > 0:
                    ratios.append(rec["power"] * rec["count"] * 256 // rec["noise"])
        if not ratios:
            return 256
        ratios.sort()
        pick = ratios[self.rng.randrange(len(ratios))]
        return max(0, min(0xFFFF, pick + self.rng.choice((0, 0, 1))))

    def expected(self):
        records = []
        for job in self.jobs:
            job["records_before"] = len(records)
            if job["silent"]:
                continue
            aborted = job["flush"] is not None or job["sweep_abort"]
            if job["status"] != ST_OK or aborted:
                hdr_job = dict(job)
                if aborted:
                    hdr_job["status"] = ST_ABORTED
                if job["cs_set"]:
                    records.append((1, lnt_model.header_record(
                        hdr_job["status"], job["tag"], job["seq"], sat_beats=job["sat_count"])))
                else:
                    records.append((1, header_record(hdr_job, 0)))
                continue
            if job["threshold"] is None:
                job["threshold"] = self.auto_threshold(job)
            if job["cs_set"]:
                records += self.expected_restricted(job)
                continue
            detections = []
            noise_sum = 0
            noise_bins = 0
            for root_index, transforms in enumerate(job["roots"]):
                profile = self.profile(job, transforms)
                zones, noise, count = scan_root(profile, job, root_index)
                detections += [r for r in zones if r["detected"]]
                noise_sum += noise
                noise_bins += count
            job["noise_sum"] = noise_sum
            job["noise_bins"] = noise_bins
            records.append((int(not detections),
                            header_record(job, len(detections), noise_sum, noise_bins)))
            for index, rec in enumerate(detections):
                records.append((int(index == len(detections) - 1), detection_record(rec)))
        return records

    def expected_restricted(self, job):
        walked, searched, short = job["walk"]
        assert len(job["roots"]) == len(walked), "transforms for every correlated root"
        found = []
        noise_sum = 0
        noise_bins = 0
        for index, transforms in enumerate(job["roots"]):
            detections, noise, count = self.rs_scan(job, index, transforms)
            found += detections
            noise_sum += noise
            noise_bins += count
        found.sort(key=lambda d: d.preamble)
        job["noise_sum"] = noise_sum
        job["noise_bins"] = noise_bins
        header = lnt_model.header_record(
            ST_OK, job["tag"], job["seq"], len(found), job["flags"], job["sat_count"],
            job["rdd_exp"], job["wmax"], job["cov_src"], noise_sum, noise_bins, short, searched,
            job["cs_set"])
        records = [(int(not found), header)]
        for index, d in enumerate(found):
            records.append((int(index == len(found) - 1), lnt_model.detection_record(d)))
        return records

    def plan_lines(self, job):
        walked, searched, short = job["walk"]
        hold = job["plan_hold"]
        lines = []
        for root in walked:
            lines.append([PLAN_ROOT, job["tag"], root["r"], 0, root["base"], len(root["starts"]),
                          root["du"], int(root["sign"] < 0), 0, 0])
            for start in root["starts"]:
                lines.append([PLAN_ZONE, job["tag"], 0, 0, 0, 0, 0, 0, start, 0])
        lines.append([PLAN_END, job["tag"], 0, len(walked), searched, 0, 0, 0, 0, short])
        out = []
        for index, fields in enumerate(lines):
            wait = 0
            if hold is not None and index >= hold[0]:
                wait = hold[1]
            out.append("P " + " ".join(str(v) for v in fields + [wait]))
        return out

    # ------------------------------------------------------------------------
    # Files
    # ------------------------------------------------------------------------
    def write(self, stim_path, exp_path):
        expected = self.expected()
        lines = []
        if self.hold is not None:
            lines.append("H %d %d" % self.hold)
        for job in self.jobs:
            if job["hold_report"]:
                # Records held from the report of this job on
                lines.append("H %d %d" % (job["records_before"], job["hold_report"]))
        if self.full_waits is not None:
            lines.append("Q %d %d" % self.full_waits)
        for job_index, job in enumerate(self.jobs):
            if job["threshold"] is None:
                job["threshold"] = 0
            lines.append("J %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
                job["tag"], job["seq"], job["lra"], job["ncs"], job["shifts"],
                job["preambles"], job["threshold"], job["window"], job["status"],
                job["flags"], job["sat_count"], job["rdd_exp"], job["wmax"], job["hold"],
                job["cov_src"], job["cs_set"], job["late"], job["after_reports"],
                job["reset_hold"], job["plan_lead"]))
            if job["cs_set"] and job["status"] == ST_OK:
                lines += self.plan_lines(job)
            if job["plan_reset"] is not None:
                # Reset of a context raised while a plan item of this job
                # waits at the head of the plan channel
                lines.append("K %d %d %d %d %d" % ((job["plan_reset"][0], job_index) +
                                                  job["plan_reset"][1:]))
            if job["sweep"] is not None:
                # Reset of the context a delay after the first beat of the job,
                # one cycle after the flush of a tag when the sweep names one
                delay, length = job["sweep"][:2]
                abort_tag = job["sweep"][2] if len(job["sweep"]) > 2 else -1
                lines.append("S %d %d %d %d %d" % ((job["tag"] >> 4) % 4, job_index, delay,
                                                   length, abort_tag))
        beats = []
        for job_index, job in enumerate(self.jobs):
            ctx = (job["tag"] >> 4) % 4
            if job["reset_at_header"]:
                # ctx_resetting rises while the header of this job is offered
                # and held back
                beats.append("X %d 1 0 0 %d 1" % (ctx, job_index))
            if job["status"] != ST_OK:
                if job["reset_end"] is not None:
                    beats += ["W %d %d" % (job["reset_end"], job_index),
                              "X %d 0 0 %d %d 0" % (ctx, job_index + 1, job_index)]
                continue
            n_words = NFFT[job["lra"]] // 4
            job_beats = []
            root_count = len(job["roots"])
            for root_index, transforms in enumerate(job["roots"]):
                list_entry = root_index
                if job["cs_set"]:
                    list_entry = job["walk"][0][root_index]["r"]
                for pair_index, (lanes, lane1_valid) in enumerate(transforms):
                    last_root = pair_index == len(transforms) - 1
                    last_occ = last_root and root_index == root_count - 1
                    if job["cs_set"]:
                        # Set only when the correlator knows the root is the last
                        last_occ = last_occ and self.rng.random() < 0.5
                    order = list(range(n_words))
                    self.rng.shuffle(order)
                    exps = [lanes[i][1] if i < len(lanes) else 0 for i in range(2)]
                    for beat_index, word in enumerate(order):
                        fields = [job["tag"], list_entry, pair_index % 12, (2 * pair_index) % 16,
                                  lane1_valid, exps[0], exps[1], int(last_root), int(last_occ),
                                  word, int(beat_index == 0), int(beat_index == n_words - 1),
                                  job["lra"], job_index]
                        data = []
                        for (re, im), _ in lanes:
                            for p in range(4):
                                data += [int(re[4 * word + p]), int(im[4 * word + p])]
                        job_beats.append("B " + " ".join(str(v) for v in fields + data))
            if job["flush"] is not None:
                cut, leftover = job["flush"]
                wait = job_index if job["flush_wait"] is None else job["flush_wait"]
                delay = ["W %d %d" % (job["leftover_delay"], job_index)] \
                    if job["leftover_delay"] else []
                flush_line = "F %d %d %d %d" % (job["tag"], job_index, wait,
                                                job["flush_at_header"])
                job_beats = job_beats[:cut] + [flush_line] + \
                    delay + job_beats[cut:cut + leftover]
            if job["reset"] is not None:
                # ctx_resetting rises here and the rest of the transforms are leftovers
                cut, leftover = job["reset"]
                job_beats = job_beats[:cut] + ["X %d 1 0 0 %d 0" % (ctx, job_index)] + \
                    job_beats[cut:cut + leftover]
            if job["reset_end"] is not None:
                # ctx_resetting falls once this job has entered and the delay passed
                job_beats += ["W %d %d" % (job["reset_end"], job_index),
                              "X %d 0 0 %d %d 0" % (ctx, job_index + 1, job_index)]
            beats += job_beats
        with open(stim_path, "w") as f:
            f.write("\n".join(lines + beats + ["E"]) + "\n")
        with open(exp_path, "w") as f:
            for last, word in expected:
                f.write("R %d %032x\n" % (last, word))
        return expected


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def place(builder, job, zone, where, power=20000):
    """Bin of zone `zone` at the low or high timing edge, or a random member."""
    length, n_fft = LRA[job["lra"]], NFFT[job["lra"]]
    ncs_prime = length if job["ncs"] == 0 else job["ncs"]
    members = sorted(zone_members(n_fft, length, ncs_prime, zone), key=lambda m: m[1])
    if where == "low":
        n = members[0][0]
    elif where == "high":
        n = members[-1][0]
    else:
        n = builder.rng.choice(members)[0]
    return (n, power, -power // 3)


def random_jobs(builder, count, lra, roots, pairs):
    for _ in range(count):
        length = LRA[lra]
        ncs = builder.rng.choice((0, 2, 5, 13, 23, 46)) if lra == 0 else \
            builder.rng.choice((0, 13, 26, 59, 119))
        ncs_prime = length if ncs == 0 else ncs
        shifts = builder.rng.randint(1, min(127, length // ncs_prime))
        preambles = builder.rng.randint(1, min(64, roots * shifts))
        job = builder.job(lra=lra, ncs=ncs, shifts=shifts, preambles=preambles,
                          window=builder.rng.randrange(16))
        for _ in range(roots):
            peaks = []
            for _ in range(builder.rng.randint(0, 4)):
                zone = builder.rng.randrange(shifts)
                peaks.append(place(builder, job, zone, builder.rng.choice(("low", "high", "any")),
                                   builder.rng.choice((3000, 20000, XF_MAX))))
            builder.root(job, pairs=pairs, peaks=peaks,
                         noise=builder.rng.choice((50, 300, 3000)),
                         deltas=builder.rng.choice(((0,), (0, 1, 2), (0, 3, 9), (0, 20, 40))))


def peak_job(builder, tag, **kw):
    """An occasion of LRA 139 with peaks far above a fixed threshold of 64,
    so that every one of its reports carries detections."""
    job = builder.job(tag=tag, lra=0, ncs=13, shifts=8, preambles=16, window=2,
                      threshold=64 * 256, **kw)
    for _ in range(2):
        zones = builder.rng.sample(range(8), 3)
        builder.root(job, pairs=2, peaks=[place(builder, job, zone, "any") for zone in zones])
    return job


# ----------------------------------------------------------------------------
# Restricted sets
# ----------------------------------------------------------------------------
def root_of(du, negative):
    """Physical root u with shift distance du and the given sign."""
    return pow(839 - du if negative else du, -1, 839)


def zone_bins(job, index, zone):
    start = job["walk"][0][index]["starts"][zone]
    return [n for n in range(1024) if (n * 839 + start * 1024) % (839 * 1024) < job["ncs"] * 1024]


def ghost_offset(job, index, k):
    walked = job["walk"][0][index]
    return dict(lnt_model.ghost_offsets(walked["du"], job["cs_set"]))[k]


def rs_peaks(b, job, index, count, power=(3000, 20000, XF_MAX), spread=False):
    """Peaks in random zones, each at a random ghost term, optionally with
    part of its energy in a neighbouring term."""
    terms = (-2, -1, 0, 1, 2) if job["cs_set"] == CS_TYPE_B else (-1, 0, 1)
    zones = len(job["walk"][0][index]["starts"])
    peaks = []
    for _ in range(count):
        zone = b.rng.randrange(zones)
        n = b.rng.choice(zone_bins(job, index, zone))
        k = b.rng.choice(terms)
        level = b.rng.choice(power)
        peaks.append(((n + ghost_offset(job, index, k)) % 1024, level, -level // 3))
        if spread:
            j = b.rng.choice(terms)
            peaks.append(((n + ghost_offset(job, index, j)) % 1024, level // 2, level // 5))
    return peaks


def zone_order(job, index, zone):
    """Bins of a zone in the order of w_v, which starts after the wrap of the zone."""
    start = job["walk"][0][index]["starts"][zone]
    member = [(n * 839 + start * 1024) % (839 * 1024) for n in range(1024)]
    return sorted((n for n in range(1024) if member[n] < job["ncs"] * 1024),
                  key=lambda n: member[n])


def metric_reach(job, index):
    """Bins that the combined metric of any zone of a correlated root reads."""
    terms = (-2, -1, 0, 1, 2) if job["cs_set"] == CS_TYPE_B else (-1, 0, 1)
    zones = len(job["walk"][0][index]["starts"])
    offsets = [ghost_offset(job, index, k) for k in terms]
    return {(n + g) % 1024 for zone in range(zones) for n in zone_bins(job, index, zone)
            for g in offsets}


def tie_root(b, job, index, spikes, noise=60):
    """Transforms that hold the given spikes and no noise where a zone metric reads,
    so that spikes of equal value give exactly equal metrics and ghost terms."""
    quiet = metric_reach(job, index)
    transforms = []
    for _ in range(1):
        lanes = []
        for _ in range(b.lanes):
            re = b.nrng.integers(-noise, noise + 1, 1024).astype(np.int64)
            im = b.nrng.integers(-noise, noise + 1, 1024).astype(np.int64)
            for n in quiet:
                re[n] = 0
                im[n] = 0
            for n, pr, pi in spikes:
                re[n] = pr
                im[n] = pi
            lanes.append(((re, im), job["wmax"]))
        transforms.append((lanes, 1))
    job["roots"].append(transforms)


def tie_spikes(job, index, metric_plan, ghost_plan, level=(20000, -6000)):
    """Spikes of metric ties (zone, position, distance) and ghost ties (zone, position,
    terms), with the planned peak bin of every zone."""
    spikes = []
    planned = {}
    for zone, position, distance in metric_plan:
        order = zone_order(job, index, zone)
        a, c = order[position], order[position + distance]
        spikes += [(a, level[0], level[1]), (c, level[0], level[1])]
        planned[zone] = ("metric", a, c, position, distance)
    for zone, position, terms in ghost_plan:
        peak = zone_order(job, index, zone)[position]
        for k in terms:
            spikes.append(((peak + ghost_offset(job, index, k)) % 1024, level[0], level[1]))
        planned[zone] = ("ghost", peak, tuple(k for k in lnt_model.GHOST_ORDER if k in terms))
    return spikes, planned


def check_ties(b, job, plans):
    """Every planned tie must be met at a detected peak, or the vectors are refused."""
    ties = []
    for index, transforms in enumerate(job["roots"]):
        b.rs_scan(job, index, transforms, ties)
    met = {(t.root_entry, t.shift): t for t in ties}
    groups = set()
    for index, planned in enumerate(plans):
        entry = job["walk"][0][index]["r"]
        for zone, plan in sorted(planned.items()):
            tie = met.get((entry, zone))
            where = "tag %d root %d zone %d" % (job["tag"], entry, zone)
            if tie is None or not tie.detected:
                raise SystemExit("%s: planned %s tie not met at a detected peak" % (where, plan[0]))
            if plan[0] == "metric":
                _, a, c, position, distance = plan
                if tie.peak_bin != a or not tie.metric_bins or tie.metric_bins[0] != c:
                    raise SystemExit("%s: metric tie of bins %d and %d not met" % (where, a, c))
                own = position // 4 == (position + distance) // 4
                word = a // 4 == c // 4
                groups.add(("zone", distance, own))
                groups.add(("word", distance, word))
                print("rs_tie: %s metric tie, peak bin %d and bin %d at distance %d, "
                      "one group of four from the zone start: %s, one word: %s"
                      % (where, a, c, distance, "yes" if own else "no", "yes" if word else "no"))
            else:
                _, peak, terms = plan
                if tie.peak_bin != peak or tie.terms != terms:
                    raise SystemExit("%s: ghost tie of terms %s not met (got %s)"
                                     % (where, terms, tie.terms))
                print("rs_tie: %s ghost tie of terms %s at peak bin %d, term %+d wins"
                      % (where, " ".join("%+d" % k for k in terms), peak, terms[0]))
    return groups


def rs_tie_jobs(b):
    """Exact ties of the combined metric inside and across groups of four zone bins,
    and of every pair of ghost terms at a detected peak."""
    groups = set()

    # type A, 18 zones 55 bins apart: metric ties at every distance and place
    job = b.restricted_job([root_of(15, 0)], 15, CS_TYPE_A, preambles=64, window=1,
                           threshold=1024)
    plan = [(zone, zone % 6, 1 + zone // 6) for zone in range(18)]
    spikes, planned = tie_spikes(job, 0, plan, [])
    tie_root(b, job, 0, spikes)
    groups |= check_ties(b, job, [planned])

    # type A, du 60: ghost pairs and the triple, and metric ties
    job = b.restricted_job([root_of(60, 1)], 15, CS_TYPE_A, preambles=64, window=2,
                           threshold=1024)
    ghosts = [(0, 3, (0, -1)), (4, 5, (0, 1)), (8, 2, (-1, 1)), (12, 6, (-1, 0, 1))]
    metrics = [(2, 1, 1), (6, 2, 1), (10, 0, 2), (14, 3, 3)]
    spikes, planned = tie_spikes(job, 0, metrics, ghosts)
    tie_root(b, job, 0, spikes)
    groups |= check_ties(b, job, [planned])

    # type B, du 60 of both signs: every pair of the five terms, triples and all five
    job = b.restricted_job([root_of(60, 0), root_of(60, 1)], 15, CS_TYPE_B, preambles=64,
                           window=2, threshold=1024)
    pairs = [(i, j) for n, i in enumerate(lnt_model.GHOST_ORDER)
             for j in lnt_model.GHOST_ORDER[n + 1:]]
    plans = []
    first = [(zone, 2 + zone % 5, pair) for zone, pair in enumerate(pairs[:8])]
    spikes, planned = tie_spikes(job, 0, [], first)
    tie_root(b, job, 0, spikes)
    plans.append(planned)
    second = [(0, 4, pairs[8]), (1, 3, pairs[9]), (2, 5, (-1, 1, -2, 2)),
              (3, 2, (0, -1, 1, -2, 2)), (4, 6, (1, -2, 2))]
    spikes, planned = tie_spikes(job, 1, [(5, 1, 1), (6, 2, 2), (7, 0, 3)], second)
    tie_root(b, job, 1, spikes)
    plans.append(planned)
    groups |= check_ties(b, job, plans)

    for key in ("zone", "word"):
        for distance in (1, 2, 3):
            if (key, distance, True) not in groups:
                raise SystemExit("rs_tie: no metric tie at distance %d inside one group of four "
                                 "counted by %s" % (distance, key))
    print("rs_tie: metric ties at distances 1 to 3 inside and across groups of four, "
          "counted from the zone start and by word, and ghost ties of all 10 pairs of terms")


def rs_random_job(b, cs_set, roots=None, ncs=None, pairs=1, peaks=3, **kw):
    if ncs is None:
        ncs = b.rng.choice((15, 18, 22, 32, 46, 69, 100, 137) if cs_set == CS_TYPE_B else
                           (15, 18, 22, 32, 46, 69, 100, 158, 202, 237))
    if roots is None:
        roots = []
        while len(roots) < b.rng.randint(1, 4):
            u = b.rng.randrange(1, 839)
            du = lnt_model.shift_distance(u)[0]
            if lnt_model.shift_plan(du, ncs, cs_set):
                roots.append(u)
    kw.setdefault("preambles", b.rng.randint(1, 64))
    kw.setdefault("window", b.rng.randrange(16))
    job = b.restricted_job(roots, ncs, cs_set, **kw)
    for index in range(len(job["walk"][0])):
        b.rs_root(job, index, pairs=pairs,
                  peaks=rs_peaks(b, job, index, b.rng.randint(0, peaks),
                                 spread=b.rng.random() < 0.5),
                  noise=b.rng.choice((50, 300, 3000)),
                  deltas=b.rng.choice(((0,), (0, 1, 2), (0, 3, 9))))
    return job


def rs_full_queue_jobs(b):
    """Per episode the report of an ordinary job is held while the job behind
    it is killed and two failed jobs fill the queue, so no job accumulates. A
    restricted occasion then waits outside the full queue while its plan
    arrives, and must keep every item of it until its job enters."""
    tags = iter(range(1, 16))
    for kill in ("reset", "abort", "target"):
        peak_job(b, next(tags), hold_report=3000)
        if kill == "target":
            # Abort of a job past accumulation, so only the abort target is kept
            killed = peak_job(b, next(tags), flush=(1 << 20, 0), flush_wait=0)
        else:
            # Kill of the restricted job accumulating behind the held one, in
            # its second root, by a reset of context 2 or by an abort
            tag = next(tags) | (0x20 if kill == "reset" else 0)
            killed = b.restricted_job((3, 6, 4), 46, CS_TYPE_A, preambles=16, window=2, tag=tag)
            if kill == "reset":
                killed.update(silent=True, reset=(NFFT[1] // 4 + 100, 20), reset_end=50)
            else:
                killed.update(flush=(NFFT[1] // 4 + 150, 20), flush_wait=0)
            for index in range(3):
                b.rs_root(killed, index, peaks=rs_peaks(b, killed, index, 2))
        b.job(tag=next(tags), status=ST_TIMEOUT)
        b.job(tag=next(tags), status=ST_ROW_DUP)
        rs_random_job(b, CS_TYPE_A, roots=(3, 6, 4), ncs=46, preambles=16, tag=next(tags),
                      late=1)
    # Occasions that waited with the entry of a killed accumulating job kept,
    # and with that of an abort target kept
    b.full_waits = (2, 2)


# Occasion of reset_plan_rest whose first plan item meets the kill of another job
LIVE_TAG = 0x0C


def reset_plan_rest_jobs(b):
    """Context resets raised while a plan item waits at the head of the plan
    channel. The plans of the restricted jobs start while the last transform
    of the unrestricted job ahead of them is still arriving, as the correlator
    starts an occasion once the transforms of the previous one have left it."""
    lead = NFFT[0] // 4
    roots = (3, 6, 4)

    # Kill of a queued job whose first item waits. The rest of its plan must
    # be dropped, as no later job takes an item to free the channel.
    peak_job(b, 0x04)
    b.restricted_job(roots, 46, CS_TYPE_A, preambles=16, window=2, tag=0x11, silent=True,
                     plan_lead=lead, plan_reset=(1, 0, 100, RESET_OWN))
    peak_job(b, 0x06)

    # Kill of a failed job of context 1 while the first item of the restricted
    # job of context 0 behind it waits. That item and the rest of its plan
    # must be kept for their own job.
    peak_job(b, 0x08, after_reports=2)
    b.job(tag=0x1A, status=ST_TIMEOUT, silent=True)
    rs_random_job(b, CS_TYPE_A, roots=roots, ncs=46, preambles=16, tag=LIVE_TAG,
                  plan_lead=lead, plan_reset=(1, 0, 100, RESET_OTHER))
    peak_job(b, 0x0E)

    # A job of context 1 waits outside the queue, held full by a report, while
    # its plan arrives. The reset rises with the first item waiting, and the
    # job enters silent with its plan still on the channel.
    peak_job(b, 0x07, after_reports=5, hold_report=1500)
    for tag, status in ((0x09, ST_TIMEOUT), (0x0B, ST_ROW_DUP), (0x0D, ST_TIMEOUT)):
        b.job(tag=tag, status=status)
    b.restricted_job(roots, 46, CS_TYPE_A, preambles=16, window=2, tag=0x13, silent=True,
                     reset_hold=3, plan_reset=(1, 0, 2500, RESET_ENTER))
    peak_job(b, 0x05)


def rs_scenario(b, name):
    if name == "rs_type_a":
        for _ in range(4):
            rs_random_job(b, CS_TYPE_A)
    elif name == "rs_type_b":
        for _ in range(4):
            rs_random_job(b, CS_TYPE_B)
    elif name == "rs_boundary":
        # du just below and at the case limits of the shift plan, and du 161
        # of roots 370 and 469, whose du N / L lies near one half
        for cs_set, ncs, pairs in ((CS_TYPE_A, 15, (279, 280, 284, 285)),
                                   (CS_TYPE_B, 15, (167, 168, 213, 214)),
                                   (CS_TYPE_B, 15, (239, 240, 335, 336)),
                                   (CS_TYPE_B, 22, (161, 161, 211, 212)),
                                   (CS_TYPE_A, 46, (161, 161, 264, 265))):
            roots = [root_of(du, index % 2) for index, du in enumerate(pairs)]
            if cs_set == CS_TYPE_B and ncs == 22:
                roots[0], roots[1] = 370, 469
            rs_random_job(b, cs_set, roots=roots, ncs=ncs, peaks=4, preambles=64)
    elif name == "rs_edges":
        # Ghosts that wrap past bin 0 and bin 1023, equal metrics and equal
        # ghost values, zones at and above PREAMBLES
        zones = len(lnt_model.shift_plan(100, 15, CS_TYPE_B))
        job = b.restricted_job([root_of(100, 0), root_of(100, 1)], 15, CS_TYPE_B,
                               preambles=zones + 2, window=7)
        g1 = ghost_offset(job, 0, 1)
        g2 = ghost_offset(job, 0, 2)
        first = zone_bins(job, 0, 0)
        b.rs_root(job, 0, peaks=[(1, 20000, 0), ((first[1] - g2) % 1024, 20000, 0),
                                 ((first[3] + g1) % 1024, 9000, 9000),
                                 ((first[3] - g1) % 1024, 9000, 9000),
                                 (1023, 30000, 100)])
        last = zone_bins(job, 1, len(job["walk"][0][1]["starts"]) - 1)
        tie = zone_bins(job, 1, 1)
        b.rs_root(job, 1, peaks=[((last[-1] + g2) % 1024, XF_MAX, 0),
                                 (tie[2], 15000, 0), (tie[5], 15000, 0),
                                 ((tie[5] + g1) % 1024, 1, 0), ((tie[2] - g1) % 1024, 1, 0)])
        job = b.restricted_job([root_of(15, 0)], 15, CS_TYPE_A, preambles=20, window=15)
        b.rs_root(job, 0, peaks=[(n, 9000, 9000) for n in range(0, 1024, 37)])
    elif name == "rs_no_root":
        # An occasion whose roots give no shift at NCS 137 of type B, between
        # two ordinary occasions, and a walk that ends short
        random_jobs(b, 1, 1, 1, 1)
        b.restricted_job([1, 2, 3], 137, CS_TYPE_B, preambles=10)
        rs_random_job(b, CS_TYPE_A, preambles=64, roots=[root_of(50, 0)])
        b.restricted_job([4], 137, CS_TYPE_B, preambles=1)
        random_jobs(b, 1, 1, 1, 1)
    elif name == "rs_reset_sweep":
        # As reset_sweep with restricted jobs, where the plan of the third
        # root waits for the plan bank of the first, so a kill near the end of
        # the first scan also meets the root item that fills that plan bank
        for episode, delay in enumerate(SWEEP_RS_DELAYS):
            killed = b.restricted_job((3, 6, 4), 46, CS_TYPE_A, preambles=16, window=2,
                                      tag=0x11 + 2 * (episode % 2), silent=True,
                                      after_reports=episode, sweep=(delay, 8))
            for index in range(3):
                b.rs_root(killed, index, peaks=rs_peaks(b, killed, index, 2))
            rs_random_job(b, CS_TYPE_A, roots=(3, 6, 4), ncs=46, preambles=16,
                          tag=0x04 + 2 * (episode % 2))
    elif name == "rs_abort_reset_sweep":
        # As abort_reset_sweep with a restricted killed job, whose plan rest
        # is on the channel until its third root item is taken. The job after
        # the pair is unrestricted in every other episode, so only the drop of
        # that rest can free the channel.
        for episode, delay in enumerate(SWEEP_RS_PAIR_DELAYS):
            target = 0x08 + 2 * (episode % 2)
            killed = b.restricted_job((3, 6, 4), 46, CS_TYPE_A, preambles=16, window=2,
                                      tag=0x11 + 2 * (episode % 2), silent=True,
                                      after_reports=2 * episode, sweep=(delay, 8, target))
            for index in range(3):
                b.rs_root(killed, index, peaks=rs_peaks(b, killed, index, 2))
            b.job(tag=target, sweep_abort=True)
            if episode % 2 == 0:
                peak_job(b, 0x04)
            else:
                rs_random_job(b, CS_TYPE_A, roots=(3, 6, 4), ncs=46, preambles=16, tag=0x06)
    elif name == "rs_plan_full_queue":
        rs_full_queue_jobs(b)
    elif name == "rs_flush":
        # Flushes while the plan of the occasion is half delivered
        rs_random_job(b, CS_TYPE_A, preambles=64)
        job = rs_random_job(b, CS_TYPE_B, preambles=64,
                            roots=[root_of(30, 0), root_of(50, 1), root_of(70, 0)])
        job["flush"] = (256 + 100, 20)
        job["plan_hold"] = (14, 1)
        rs_random_job(b, CS_TYPE_A)
        random_jobs(b, 1, 1, 1, 1)
        job = rs_random_job(b, CS_TYPE_A, preambles=64, roots=[root_of(20, 0), root_of(21, 1)])
        job["flush"] = (50, 0)
        job["plan_hold"] = (3, 2)
        rs_random_job(b, CS_TYPE_B)
    elif name == "rs_flush_late":
        # Flushes once every transform of the occasion has been read, while the
        # plan item of its last root waits for a plan bank, first with a
        # restricted job behind it, then with unrestricted jobs only, whose
        # items never come to release a held item
        roots = [root_of(161, 0), root_of(339, 1), root_of(150, 0)]
        for after in ("restricted", "unrestricted"):
            job = rs_random_job(b, CS_TYPE_B, ncs=22, preambles=64, roots=roots)
            job["flush"] = (2 * (NFFT[1] // 4), 120)
            if after == "restricted":
                rs_random_job(b, CS_TYPE_A, preambles=64)
            else:
                random_jobs(b, 2, 1, 1, 1)
    elif name == "rs_tie":
        rs_tie_jobs(b)
    elif name == "rs_flush_reuse":
        # The tag of an aborted occasion comes back on a restricted occasion,
        # whose job is issued after the leftovers of the aborted one. Records
        # are held from the aborted report on, while two ordinary and two
        # failed jobs fill the queue, so the plan of the new occasion arrives
        # before its job can enter and no plan item is taken in between.
        random_jobs(b, 1, 1, 1, 1)
        aborted = b.jobs[-1]
        aborted["flush"] = (100, 40)
        random_jobs(b, 2, 0, 1, 1)
        b.job(status=ST_TIMEOUT)
        b.job(status=ST_ROW_DUP)
        rs_random_job(b, CS_TYPE_A, preambles=64, tag=aborted["tag"], late=1)
        b.hold = (1, 4000)
    elif name == "rs_time":
        # Largest zone count: type A, NCS 15, du 15 gives 18 zones
        for _ in range(2):
            job = b.restricted_job([root_of(15, 0), root_of(15, 1), root_of(16, 0)], 15,
                                   CS_TYPE_A, preambles=64, window=3)
            for index in range(3):
                b.rs_root(job, index, pairs=16 // lanes_of(b),
                          peaks=rs_peaks(b, job, index, 3))
    else:
        raise SystemExit("unknown scenario " + name)


def lanes_of(b):
    return b.lanes


def scenario(name, seed, lanes):
    b = Builder(seed, lanes)
    if name.startswith("rs_"):
        rs_scenario(b, name)
    elif name == "random_short":
        random_jobs(b, 4, 0, 3, 2)
    elif name == "random_long":
        random_jobs(b, 2, 1, 2, 2)
    elif name == "single_stream":
        job = b.job(lra=1, ncs=0, shifts=1, preambles=2, window=3, single_stream=True)
        for _ in range(2):
            b.root(job, pairs=2, peaks=[place(b, job, 0, "any")])
    elif name == "corner":
        # Peaks at zone edges, straddling a zone boundary, equal peaks and
        # windows that overlap and wrap around bin 0
        job = b.job(lra=0, ncs=17, shifts=8, preambles=13, window=9)
        edge = [place(b, job, 1, "low"), place(b, job, 2, "high"), place(b, job, 3, "low", 30000),
                place(b, job, 2, "low", 30000)]
        b.root(job, pairs=2, peaks=edge)
        tie_a = place(b, job, 5, "low", 25000)
        tie_b = place(b, job, 5, "high", 25000)
        b.root(job, pairs=2, peaks=[tie_a, (tie_b[0], tie_a[1], tie_a[2]),
                                    (0, 30000, 100), (255, 30000, 100), (1, 100, 30000)])
        b.root(job, pairs=1, peaks=[(n, 9000, 9000) for n in range(0, 256, 5)])
        # One zone per root with NCS = 0
        job = b.job(lra=0, ncs=0, shifts=1, preambles=2, window=15)
        b.root(job, pairs=2, peaks=[(3, 40000, 0)])
        b.root(job, pairs=2, peaks=[(250, XF_MIN, XF_MIN), (4, XF_MIN, XF_MIN)])
        b.root(job, pairs=1, peaks=[(7, 40000, 0)])
        job = b.job(lra=1, ncs=119, shifts=7, preambles=5, window=0)
        b.root(job, pairs=1, peaks=[place(b, job, 4, "high"), place(b, job, 6, "low")])
    elif name == "error_job":
        random_jobs(b, 1, 0, 2, 2)
        b.job(status=ST_ROW_DUP)
        b.job(status=ST_TIMEOUT)
        random_jobs(b, 1, 0, 2, 2)
    elif name == "flush":
        random_jobs(b, 1, 0, 2, 2)
        random_jobs(b, 1, 0, 3, 2)
        b.jobs[-1]["flush"] = (64 * 2 * 2 + 37, 40)
        random_jobs(b, 1, 0, 2, 2)
        random_jobs(b, 1, 1, 2, 1)
        b.jobs[-1]["flush"] = (100, 0)
        random_jobs(b, 1, 0, 1, 1)
        # The header of a complete occasion is held back and the flush meets
        # it, so the header accepted in the next cycle must read ABORTED
        random_jobs(b, 1, 0, 2, 2)
        b.jobs[-1].update(flush=(1 << 20, 0), flush_at_header=1)
        random_jobs(b, 1, 0, 1, 1)
    elif name == "flush_reuse":
        # The tag of an aborted occasion comes back on an occasion whose job is
        # issued after the leftovers of the aborted one. Records are held from
        # the aborted report on, while four failed jobs fill the queue, so the
        # transforms of the new occasion arrive before its job can enter and no
        # transform is taken in between.
        random_jobs(b, 1, 0, 2, 2)
        aborted = b.jobs[-1]
        aborted["flush"] = (64 + 20, 30)
        for status in (ST_TIMEOUT, ST_ROW_DUP, ST_TIMEOUT, ST_ROW_DUP):
            b.job(status=status)
        random_jobs(b, 1, 0, 2, 2)
        b.jobs[-1].update(tag=aborted["tag"], late=1)
        b.hold = (1, 3000)
    elif name == "flush_held":
        # An occasion is aborted with one whole transform still in the inverse
        # FFT, and four failed jobs follow it, so the fourth takes the slot of
        # the aborted job. Records are held from the abort report on, so an
        # occasion that reuses the aborted tag waits at the job input when the
        # leftover transform comes out. It must be dropped, not taken into the
        # profile of the new occasion.
        random_jobs(b, 1, 0, 2, 2)
        aborted = b.jobs[-1]
        aborted["flush"] = (64, 64)
        aborted["leftover_delay"] = 100
        for status in (ST_TIMEOUT, ST_ROW_DUP, ST_TIMEOUT, ST_ROW_DUP):
            b.job(status=status)
        random_jobs(b, 1, 0, 2, 2)
        b.jobs[-1]["tag"] = aborted["tag"]
        b.hold = (1, 3000)
    elif name == "flush_enter":
        # As flush_held, but the leftover transform comes out after the
        # occasion that reuses the aborted tag has entered, which it may do
        # once the abort report has started
        random_jobs(b, 1, 0, 2, 2)
        aborted = b.jobs[-1]
        aborted["flush"] = (64, 64)
        aborted["leftover_delay"] = 100
        random_jobs(b, 1, 0, 2, 2)
        b.jobs[-1].update(tag=aborted["tag"], after_reports=1)
    elif name == "flush_early":
        # The flush arrives before its job, which is then pushed already aborted
        random_jobs(b, 1, 0, 2, 2)
        random_jobs(b, 1, 0, 2, 1)
        b.jobs[-1]["flush"] = (0, 30)
        b.jobs[-1]["hold"] = 1
        random_jobs(b, 1, 0, 2, 2)
    elif name == "flush_wait_reuse":
        # Tag 0 on the job pushed right after the first one, then a flush
        # that arrives before its job. Both tags come back once the aborted
        # report has started, so neither occasion is queued any more.
        peak_job(b, 5)
        peak_job(b, 0)
        aborted = peak_job(b, 40, hold=1)
        aborted["flush"] = (0, 40)
        peak_job(b, 0, after_reports=3)
        peak_job(b, 40, after_reports=3)
        peak_job(b, 77)
    elif name == "flush_two_pending":
        # Two flushes arrive before either job has entered, as a context reset
        # can leave them. The first aborted job has no transforms, the second
        # has leftovers that must be dropped.
        peak_job(b, 3)
        first = peak_job(b, 10, hold=2)
        first.update(flush=(0, 0), flush_wait=1)
        second = peak_job(b, 17, hold=2)
        second.update(flush=(0, 20), flush_wait=1)
        peak_job(b, 36)
    elif name == "reset_silent":
        # Context 1 resets while one of its jobs accumulates and another is
        # queued, and a third enters during the reset. Those jobs leave
        # without records or report start, while the jobs of context 0 are
        # reported. After the reset the entry of the accumulating job is
        # used again by a new job of context 1.
        peak_job(b, 0x03)
        killed = peak_job(b, 0x15, silent=True)
        killed["reset"] = (64 * 2 + 17, 40)
        b.job(tag=0x16, silent=True)
        late = b.job(tag=0x18, silent=True, reset_hold=1)
        late["reset_end"] = 50
        peak_job(b, 0x07)
        peak_job(b, 0x15, after_reports=2)
    elif name == "reset_plan_rest":
        reset_plan_rest_jobs(b)
    elif name == "reset_held":
        # Context 1 resets while the header of its failed job is offered at
        # the head and held back, as with the writer clock still stopped.
        # The kill takes the header back, the failed job queued behind it
        # leaves silently too, and the job of context 0 after them is
        # reported. Once the reset has fallen, a new occasion of context 1
        # takes the entry of the held job.
        b.job(tag=0x15, status=ST_MISSING_DATA, silent=True, reset_at_header=True)
        b.job(tag=0x16, status=ST_MISSING_DATA, silent=True, reset_end=50)
        peak_job(b, 0x07)
        peak_job(b, 0x15, after_reports=1)
    elif name == "flush_wrapped":
        # Three failed jobs and the target fill the queue behind the first
        # report while records are held, so the target sits in slot 0 below
        # the head when the flush comes
        peak_job(b, 0x02)
        for tag, status in ((0x0A, ST_TIMEOUT), (0x0B, ST_ROW_DUP), (0x0C, ST_TIMEOUT)):
            b.job(tag=tag, status=status)
        target = peak_job(b, 0x0D)
        target.update(flush=(128 + 20, 40), flush_wait=1)
        peak_job(b, 0x0E)
        b.hold = (1, 3000)
    elif name == "reset_wrapped":
        # As flush_wrapped, with a reset of context 1 instead of the flush.
        # Its job in slot 0 leaves silently, and a later occasion of context
        # 1 takes the same entry.
        peak_job(b, 0x02)
        for tag, status in ((0x0A, ST_TIMEOUT), (0x0B, ST_ROW_DUP), (0x0C, ST_TIMEOUT)):
            b.job(tag=tag, status=status)
        killed = peak_job(b, 0x1D, silent=True)
        killed.update(reset=(128 + 20, 40), reset_end=50)
        peak_job(b, 0x0E)
        peak_job(b, 0x1D, after_reports=5)
        b.hold = (1, 3000)
    elif name == "reset_sweep":
        # Per episode a job of context 1 with three roots, so that its third
        # root waits for the bank of the first, is killed by a reset at one of
        # the delays. The job of context 0 behind it must be reported alone.
        for episode, delay in enumerate(SWEEP_DELAYS):
            killed = b.job(tag=0x11 + 2 * (episode % 2), lra=0, ncs=13, shifts=8, preambles=24,
                           window=2, threshold=64 * 256, silent=True, after_reports=episode,
                           sweep=(delay, 8))
            for _ in range(3):
                zones = b.rng.sample(range(8), 3)
                b.root(killed, pairs=1, peaks=[place(b, killed, zone, "any") for zone in zones])
            peak_job(b, 0x04 + 2 * (episode % 2))
    elif name == "abort_reset_sweep":
        # Per episode a reset of context 1 kills the accumulating job in the
        # cycle in which a flush aborts the job of context 0 queued behind it,
        # which has no transforms yet. The job after the pair is reported.
        for episode, delay in enumerate(SWEEP_PAIR_DELAYS):
            target = 0x08 + 2 * (episode % 2)
            killed = b.job(tag=0x11 + 2 * (episode % 2), lra=0, ncs=13, shifts=8, preambles=24,
                           window=2, threshold=64 * 256, silent=True, after_reports=2 * episode,
                           sweep=(delay, 8, target))
            for _ in range(3):
                zones = b.rng.sample(range(8), 3)
                b.root(killed, pairs=1, peaks=[place(b, killed, zone, "any") for zone in zones])
            b.job(tag=target, sweep_abort=True)
            peak_job(b, 0x04 + 2 * (episode % 2))
    elif name == "full_scale":
        # The largest legal profile: 192 transforms of -2^17 in both parts
        job = b.job(lra=0, ncs=13, shifts=8, preambles=64, window=2, threshold=255)
        full = [(n, XF_MIN, XF_MIN) for n in range(NFFT[0])]
        b.root(job, pairs=192 // lanes, peaks=full, deltas=(0,))
        b.root(job, pairs=2, peaks=[place(b, job, 3, "any")])
    elif name == "noise_figure":
        # Occasion noise figure: 64 roots with every bin but the peak outside
        # the window, windows covering every bin, and a failed occasion
        job = b.job(lra=1, ncs=0, shifts=1, preambles=1, window=0, cov_src=1)
        for _ in range(64):
            b.root(job, pairs=1, peaks=[place(b, job, 0, "any", XF_MAX)], noise=XF_MAX,
                   deltas=(0, 0, 1))
        job = b.job(lra=0, ncs=2, shifts=64, preambles=64, window=15, cov_src=1)
        for _ in range(2):
            b.root(job, pairs=2, noise=3000)
        b.job(status=ST_TIMEOUT, cov_src=1)
        random_jobs(b, 2, 0, 5, 2)
        job = b.job(lra=0, ncs=13, shifts=8, preambles=64, window=2, threshold=255, cov_src=0)
        full = [(n, XF_MIN, XF_MIN) for n in range(NFFT[0])]
        for _ in range(3):
            b.root(job, pairs=192 // lanes, peaks=full, deltas=(0,))
    elif name == "budget":
        for _ in range(2):
            job = b.job(lra=0, ncs=8, shifts=16, preambles=64, window=4)
            for _ in range(4):
                peaks = [place(b, job, b.rng.randrange(16), "any") for _ in range(3)]
                b.root(job, pairs=96, peaks=peaks, deltas=(0, 1))
    else:
        raise SystemExit("unknown scenario " + name)
    return b


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--expect", required=True)
    args = parser.parse_args()
    builder = scenario(args.scenario, args.seed, args.lanes)
    expected = builder.write(args.stim, args.expect)
    detections = sum(1 for _, word in expected if word & 0xF == 2)
    headers = [word for _, word in expected if word & 0xF == 1 and (word >> 4) & 0xF == ST_OK]
    no_bins = sum(1 for word in headers if word >> 112 == 0)
    wide = sum(1 for word in headers if (word >> 104) & 0x3F != 0)
    print("%s: %d jobs, %d records, %d detections, %d OK headers, %d with no noise bin,"
          " %d with a noise exponent" % (args.scenario, len(builder.jobs), len(expected),
                                         detections, len(headers), no_bins, wide))
    if args.scenario == "noise_figure" and (no_bins == 0 or wide == 0):
        raise SystemExit("noise_figure: stimulus misses its header cases")
    if args.scenario == "flush_wait_reuse" and any((word >> 32) & 0xFF == 0 for word in headers):
        raise SystemExit("flush_wait_reuse: an occasion that is not aborted has no detection")
    if args.scenario == "reset_plan_rest" and not any(
            (word >> 8) & 0xFF == LIVE_TAG and (word >> 32) & 0xFF for word in headers):
        raise SystemExit("reset_plan_rest: the occasion behind the killed job has no detection")


if __name__ == "__main__":
    main()
