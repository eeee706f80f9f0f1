# ============================================================================
# test_model.py : self-checks and factor accuracy of the model
# ============================================================================

import argparse
import math
import os
import sys
from fractions import Fraction

# Keep BLAS on one thread. The factors are at most 16 x 16, and threads only
# contend with the other jobs of the regression.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

from . import float_model as fm  # noqa: E402
from . import lnt_model as lm  # noqa: E402
from . import test_contexts  # noqa: E402

EVM_LIMIT_DB = -45.0


def evm_db(test, ref):
    err = np.sum(np.abs(test - ref) ** 2)
    return 10.0 * math.log10(max(err, 1e-300) / np.sum(np.abs(ref) ** 2))


# ----------------------------------------------------------------------------
# Operator and transform checks
# ----------------------------------------------------------------------------


def check_zc():
    worst = 0.0
    for length, roots in ((139, (1, 2, 70, 138)), (839, (1, 129, 500, 838))):
        for u in roots:
            gr, gi = lm.zc_reference(u, length)
            diff = (gr + 1j * gi) / 32767.0 - fm.zc_exact(u, length)
            worst = max(worst, float(np.max(np.abs(diff))))
    assert worst < 1e-4, worst
    print(f"zc reference against DFT of x_u: max error {worst:.2e}")


def disk_input(rng, count, radius):
    """Complex integers inside a disk, so that no stage can saturate."""
    mag = radius * np.sqrt(rng.uniform(0.0, 1.0, count))
    phase = rng.uniform(0.0, 2.0 * math.pi, count)
    return np.round(mag * np.cos(phase)).astype(np.int64), np.round(mag * np.sin(phase)).astype(np.int64)


def ifft_bounds(nfft, peak):
    """Largest and RMS error in output lsb of the 18-bit radix-2^2 transform.

    Every stage halves, so an error made at stage t reaches the output scaled
    by at most 1 and its mean square by 2^-(S-1-t). A halving adds 0 or 1/2 per
    part, a twiddle product 1/2 per part from rounding plus the table error
    times the input magnitude peak.
    """
    stages = nfft.bit_length() - 1
    tw_re, tw_im = lm.twiddle(nfft)
    m = np.arange(tw_re.size)
    exact = 65536.0 * np.exp(2j * math.pi * m / nfft)
    table = float(np.max(np.abs(tw_re + 1j * tw_im - exact))) / 65536.0
    largest, square = 0.0, 0.0
    for t in range(stages):
        stage_max = math.sqrt(0.5)
        stage_square = 2 * 0.125
        if t % 2 == 1 and t < stages - 1:
            stage_max += math.sqrt(0.5) + table * peak
            stage_square += 2 / 12.0 + (table * peak) ** 2
        largest += stage_max
        square += stage_square * 2.0 ** -(stages - 1 - t)
    return largest, math.sqrt(square)


def check_twiddle():
    for nfft in (256, 1024):
        stages = nfft.bit_length() - 1
        tw_re, tw_im = lm.twiddle(nfft)
        assert tw_re.size == 3 * nfft // 4 + 1, tw_re.size
        used = max(int(lm.twiddle_index(nfft, t).max()) for t in range(1, stages, 2))
        assert used <= 3 * nfft // 4, used
        assert (tw_re[nfft // 4], tw_im[nfft // 4]) == (0, 65536)
        assert (tw_re[3 * nfft // 4], tw_im[3 * nfft // 4]) == (0, -65536)
        m = np.arange(tw_re.size)
        exact = 65536.0 * np.exp(2j * math.pi * m / nfft)
        assert np.max(np.abs(tw_re - exact.real)) <= 0.5
        assert np.max(np.abs(tw_im - exact.imag)) <= 0.5
        print(f"twiddle {nfft}: T(0) to T({3 * nfft // 4}), largest index used {used}")


def check_ifft():
    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "unit", "ifft"))
    import ifft_model
    rng = np.random.default_rng(7)
    radius = (1 << 17) - 64
    for nfft in (256, 1024):
        zr, zi = disk_input(rng, (6, nfft), radius)
        zr[4], zi[4] = np.round(rng.normal(0.0, 12000.0, (2, nfft))).astype(np.int64)
        zr[5] = zi[5] = 0
        zr[5, 17], zi[5, 17] = radius, 0
        xr, xi = lm.ifft_dif(zr, zi)
        ref = np.fft.ifft(zr + 1j * zi, axis=-1)
        err = np.abs(xr + 1j * xi - ref)
        largest, rms = ifft_bounds(nfft, radius * math.sqrt(2))
        assert float(err.max()) <= largest, (err.max(), largest)
        assert float(np.sqrt(np.mean(err ** 2))) <= rms, (np.sqrt(np.mean(err ** 2)), rms)

        # the unit test copy must match bit for bit, saturating inputs included
        extreme = rng.choice([-(1 << 17), (1 << 17) - 1], (2, nfft))
        for row_re, row_im in list(zip(zr[:2], zi[:2])) + [tuple(extreme)]:
            exact = ifft_model.ifft_exact(list(zip(row_re.tolist(), row_im.tolist())))
            out_re, out_im = lm.ifft_dif(row_re, row_im)
            assert exact == list(zip(out_re.tolist(), out_im.tolist()))
        print(f"ifft {nfft}: max error {err.max():.2f} lsb (bound {largest:.2f}), "
              f"rms {np.sqrt(np.mean(err ** 2)):.2f} lsb (expected {rms:.2f})")


def check_rsqrt():
    worst = 0.0
    for m in range(1 << 22, 1 << 24, 997):
        y1 = lm.rsqrt(m)
        exact = (1 << 22) / math.sqrt(m / (1 << 24))
        worst = max(worst, abs(y1 - exact) / exact)
    assert worst < 2e-6, worst
    print(f"reciprocal square root: max relative error {worst:.2e}")


def check_identity():
    rng = np.random.default_rng(3)
    n = 4
    z_re = rng.integers(-16384, 16384, (n, 50))
    z_im = rng.integers(-16384, 16384, (n, 50))
    fac = lm.identity_factor(n)
    x_re, x_im, _ = lm.whiten(fac, z_re, z_im)
    assert np.array_equal(x_re, z_re * 256) and np.array_equal(x_im, z_im * 256)
    print("identity factor whitens to a pass-through")


def check_push_tag():
    block = lm.Block(16)
    desc = lm.Descriptor(tag=0x21, streams_log2=0, symbols=1, roots=[5], ncs=0, shifts=1)
    assert block.push(desc)[0] == 0
    other = lm.Descriptor(**{**desc.__dict__, "tag": 0x22})
    assert block.push(other)[0] == 0
    assert block.push(desc)[0] == 11

    # tag checked last, so an earlier reason wins
    bad = lm.Descriptor(**{**desc.__dict__, "load": 20000})
    assert block.push(bad)[0] == 10

    # a report committed in the cycle of the push frees its tag first
    block.mark_reported(1)
    assert block.push(desc)[0] == 0
    assert block.push(other)[0] == 11
    assert lm.REJECT_NAMES[11] == "TAG"
    print("push check: TAG rejects a queued tag, a committed report frees it")


def check_header_flags():
    record = lm.header_record(lm.STATUS_OK, 1, 0, flags=0x3F)
    assert (record >> 40) & 0x3F == 0x2F
    record = lm.header_record(lm.STATUS_OK, 1, 0, flags=0x3F, roots_short=1)
    assert (record >> 40) & 0x3F == 0x3F
    print("report header: flag bit 4 only from the roots-short flag")


def check_push_free_count():
    cases = (
        # lra, streams_log2, symbols, ncoh, groups, expected reason
        (0, 4, 6, 6, 1, 12),
        (0, 4, 7, 7, 1, 0),
        (0, 4, 12, 12, 1, 0),
        (1, 4, 1, 1, 1, 12),
        (1, 4, 2, 2, 1, 0),
        (0, 2, 1, 1, 1, 12),
        (0, 2, 2, 2, 1, 0),
        (1, 2, 1, 1, 1, 0),
        (0, 0, 1, 1, 1, 0),
    )
    for lra, log2, symbols, ncoh, groups, reason in cases:
        desc = lm.Descriptor(tag=3, lra=lra, streams_log2=log2, symbols=symbols, ncoh=ncoh,
                             groups=groups, roots=[5], cov_src=lm.COV_FREE)
        assert lm.push_check(desc, 16, 0, 1) == reason, (lra, log2, symbols, reason)
        desc.cov_src = lm.COV_SEQUENCE
        assert lm.push_check(desc, 16, 0, 1) == 0

    # every other reason comes first
    desc = lm.Descriptor(tag=3, streams_log2=4, symbols=1, roots=[5], cov_src=lm.COV_FREE)
    assert lm.push_check(desc, 16, 0, 1, queued_tags={3}) == 11
    assert lm.push_check(desc, 4, 0, 1) == 4
    assert lm.push_check(desc, 16, 0, 1) == 12
    assert lm.REJECT_NAMES[12] == "FREE_COUNT"

    assert desc.registers()[0] >> 29 == 1
    desc.cov_src = lm.COV_SEQUENCE
    assert desc.registers()[0] >> 29 == 0
    print("push check: FREE_COUNT at F x SYMBOLS below twice the stream count, checked last")


def check_header_noise():
    record = lm.header_record(lm.STATUS_OK, 1, 0, cov_src=1, noise_sum=(1 << 58) + 12345,
                              noise_bins=64 * 1023)
    assert (record >> 77) & 1 == 1
    assert (record >> 80) & 0xFFFFFF == ((1 << 58) + 12345) >> 35
    assert (record >> 104) & 0x3F == 35
    assert record >> 112 == 64 * 1023
    assert (record >> 78) & 0x3 == 0 and (record >> 110) & 0x3 == 0
    record = lm.header_record(lm.STATUS_OK, 1, 0, noise_sum=(1 << 24) - 1, noise_bins=3)
    assert (record >> 80) & 0xFFFFFF == (1 << 24) - 1 and (record >> 104) & 0x3F == 0

    dropped = lm.Result(status=lm.STATUS_TIMEOUT, cov_src=1, noise_sum=99, noise_bins=7)
    header = lm.report_records(dropped, 5, 2)[0]
    assert header >> 77 == 0
    print("report header: source bit and occasion noise figure, zero in error reports")


def random_rows(rng, desc, hot_guard=0):
    """Raw beats of every row with an optional guard-only block hotter than the rest."""
    rows = {}
    for a in range(desc.streams):
        for s in range(desc.symbols):
            beats = []
            for b in range(desc.row_beats):
                parts = rng.integers(-32768, 32768, 8)
                exponent = int(rng.integers(0, 4))
                if hot_guard and b == 0:
                    exponent = 4 + hot_guard
                data = 0
                for j, p in enumerate(parts):
                    data |= (int(p) & 0xFFFF) << (16 * j)
                beats.append((data, exponent))
            rows[(a, s)] = beats
    return rows


def free_reference(desc, rows):
    """Free-bin covariance straight from section 2.2 and 7.2."""
    n = desc.streams
    row_sc = 4 * desc.row_beats
    free = [k for k in range(row_sc) if not desc.kbar <= k < desc.kbar + desc.length]
    assert len(free) == desc.free_bins
    stored = {}
    for key, beats in rows.items():
        words = []
        for data, exponent in beats:
            parts = [((data >> (16 * j)) & 0xFFFF) for j in range(8)]
            parts = [p - 0x10000 if p >= 0x8000 else p for p in parts]
            if all(-16384 <= p <= 16383 for p in parts):
                words.append(([max(-16384, min(16383, p)) for p in parts], exponent))
            else:
                words.append(([max(-16384, min(16383, (p + 1) >> 1)) for p in parts],
                              exponent + 1))
        stored[key] = words
    top = [max(e for s in range(desc.symbols) for _, e in stored[(a, s)]) for a in range(n)]
    vectors = []
    for s in range(desc.symbols):
        for k in free:
            vec = []
            for a in range(n):
                parts, e = stored[(a, s)][k // 4]
                d = top[a] - e
                half = (1 << (d - 1)) if d else 0
                vec.append(complex((parts[2 * (k % 4)] + half) >> d,
                                   (parts[2 * (k % 4) + 1] + half) >> d))
            vectors.append(vec)
    y = np.array(vectors, dtype=complex).T
    a_full = y @ y.conj().T
    return top, a_full


def check_free_covariance():
    rng = np.random.default_rng(29)
    for lra, log2, symbols, kbar, hot in ((0, 2, 2, 0, 3), (0, 3, 4, 5, 0), (1, 1, 1, 25, 2),
                                          (1, 2, 2, 7, 0)):
        desc = lm.Descriptor(tag=1, lra=lra, kbar=kbar, streams_log2=log2, symbols=symbols,
                             ncoh=symbols, groups=1, roots=[5], load=400, retry_load=800,
                             cov_src=lm.COV_FREE, window=2)
        raw = random_rows(rng, desc, hot)
        res = lm.process_packet(desc, raw)
        top, a_full = free_reference(desc, raw)
        assert list(res.debug["stream_exp"]) == top
        n = desc.streams
        for i in range(n):
            for j in range(i + 1):
                assert res.debug["acc_re"][i][j] == int(round(a_full[i, j].real))
                assert res.debug["acc_im"][i][j] == int(round(a_full[i, j].imag))

        assert res.cov_src == 1

        # with the sequence source the guard lanes decide nothing
        desc.cov_src = lm.COV_SEQUENCE
        seq_res = lm.process_packet(desc, raw)
        quiet = {}
        for key, beats in raw.items():
            words = []
            for b, (data, exponent) in enumerate(beats):
                lanes = lm.sequence_lanes(desc, b)
                for j in range(4):
                    if not lanes[j]:
                        data &= ~(0xFFFFFFFF << (32 * j))
                words.append((data, exponent if any(lanes) else 0))
            quiet[key] = words
        quiet_res = lm.process_packet(desc, quiet)
        assert lm.report_records(seq_res, 1, 0) == lm.report_records(quiet_res, 1, 0)
        assert seq_res.cov_src == 0
    print("free-bin covariance matches a direct sum over the guard subcarriers")


def check_noise_figure():
    rng = np.random.default_rng(31)
    desc = lm.Descriptor(tag=1, streams_log2=1, symbols=2, ncoh=2, groups=1, roots=[5, 7, 11],
                         shifts=2, ncs=60, preambles=6, window=3, threshold=1 << 12)
    raw = random_rows(rng, desc)
    stored = {}
    for key, beats in raw.items():
        stored[key] = [lm.store_beat(d, e, lm.fit_lanes(desc, b))[:2]
                       for b, (d, e) in enumerate(beats)]
    res = lm.process_occasion(desc, stored, keep_profiles=True)
    total_sum, total_bins = 0, 0
    for profile in res.profiles:
        inside = np.zeros(desc.nfft, dtype=bool)
        for v in range(desc.shifts):
            w = (np.arange(desc.nfft) * desc.length + v * desc.ncs_eff * desc.nfft) \
                % (desc.length * desc.nfft)
            zone = np.nonzero(w < desc.ncs_eff * desc.nfft)[0]
            peak = max(zone, key=lambda k: (int(profile[k]), -int(w[k])))
            for d in range(-desc.window, desc.window + 1):
                inside[(peak + d) % desc.nfft] = True
        total_sum += int(profile[~inside].sum())
        total_bins += int((~inside).sum())
    assert (res.noise_sum, res.noise_bins) == (total_sum, total_bins)
    print(f"occasion noise figure: NS {total_sum}, NB {total_bins} over {len(desc.roots)} roots")


def check_ring_registers():
    ring = lm.RingRegisters(40)
    assert not ring.write_size(65) and ring.size == 0 and ring.ring_cfg
    ring.ring_cfg = 0
    ring.set_enable(1)
    assert not ring.enable and ring.ring_cfg
    ring.ring_cfg = 0
    top = (1 << 40) - 66 * 16
    assert not ring.write_base(False, top & 0xFFFFFFFF)
    assert not ring.write_base(True, top >> 32)
    assert not ring.write_size(66) and ring.size == 66
    ring.set_enable(1)
    assert ring.enable and not ring.ring_cfg

    # PSLVERR for any size while running, no RING_CFG
    assert ring.write_size(10) and ring.size == 66 and not ring.ring_cfg
    assert ring.write_size(100) and ring.size == 66 and not ring.ring_cfg

    # refused below 66 while halted
    ring.halt()
    assert not ring.write_size(10) and ring.size == 66 and ring.ring_cfg
    ring.ring_cfg = 0
    assert ring.resume() == (True, False) and not ring.halted

    # resume across the top of the address space stays halted
    ring.halt()
    assert not ring.write_size(67)
    assert ring.resume() == (False, False) and ring.halted and ring.ring_cfg
    assert not ring.write_size(66)
    assert ring.resume() == (True, True) and not ring.halted
    ring.halt()
    assert ring.resume() == (True, False)
    print("ring registers: size below 66 refused while writable, resume across the top refused")


# ----------------------------------------------------------------------------
# Restricted cyclic-shift sets
# ----------------------------------------------------------------------------

RESTRICTED_TABLES = (
    ("1.25 kHz type A", lm.CS_TYPE_A,
     (15, 18, 22, 26, 32, 38, 46, 55, 68, 82, 100, 128, 158, 202, 237)),
    ("1.25 kHz type B", lm.CS_TYPE_B,
     (15, 18, 22, 26, 32, 38, 46, 55, 68, 82, 100, 118, 137)),
    ("5 kHz type A", lm.CS_TYPE_A,
     (36, 57, 72, 81, 89, 94, 103, 112, 121, 132, 137, 152, 173, 195, 216, 237)),
    ("5 kHz type B", lm.CS_TYPE_B,
     (36, 57, 60, 63, 65, 68, 71, 77, 81, 85, 97, 109, 122, 137)),
)
ZONE_LIMIT = {lm.CS_TYPE_A: 18, lm.CS_TYPE_B: 11}
TERMS = {lm.CS_TYPE_A: (-1, 0, 1), lm.CS_TYPE_B: (-2, -1, 0, 1, 2)}
LONG = 839
POINTS = 1024
SPAN = LONG * POINTS


def plan_faults(starts, ncs, cs_set, du):
    """Broken properties of one shift plan, empty when it is sound."""
    faults = []
    if any(b <= a for a, b in zip(starts, starts[1:])):
        faults.append("starts do not ascend")
    if starts and (starts[0] < 0 or starts[-1] + ncs > LONG):
        faults.append("a zone leaves the sequence")
    if len(starts) > ZONE_LIMIT[cs_set]:
        faults.append(f"{len(starts)} zones")
    return faults


def check_shift_plans():
    failures = []
    for label, cs_set, table in RESTRICTED_TABLES:
        counts = []
        for ncs in table:
            for du in range(1, 420):
                starts = lm.shift_plan(du, ncs, cs_set)
                faults = plan_faults(starts, ncs, cs_set, du)
                if starts:
                    # every moved zone of every shift, counted per position
                    moved = [(c + k * du + np.arange(ncs)) % LONG
                             for c in starts for k in TERMS[cs_set]]
                    hits = np.bincount(np.concatenate(moved), minlength=LONG)
                    if hits.max() > 1:
                        faults.append(f"moved zones overlap at {int(np.argmax(hits))}")
                failures += [(label, ncs, du, f) for f in faults]
                counts.append(len(starts))
        print(f"shift plan {label}: {len(table)} NCS x 419 du, most zones {max(counts)}")

    # the ascending, fitting and bounded plan holds for every NCS of the field
    for cs_set in (lm.CS_TYPE_A, lm.CS_TYPE_B):
        for ncs in range(lm.RESTRICTED_NCS_MIN, LONG + 1):
            for du in range(1, 420):
                starts = lm.shift_plan(du, ncs, cs_set)
                failures += [(f"set {cs_set}", ncs, du, f)
                             for f in plan_faults(starts, ncs, cs_set, du)]
    for case in failures[:10]:
        print("shift plan fault:", case)
    assert not failures, len(failures)
    print("shift plan: NCS 15 to 839, starts ascend, fit and stay within 18 (A) and 11 (B) zones")


def check_ghost_offsets():
    for cs_set in (lm.CS_TYPE_A, lm.CS_TYPE_B):
        for du in range(1, 420):
            expect = []
            for k in TERMS[cs_set]:
                exact = Fraction(k * du * POINTS, LONG)
                assert exact - math.floor(exact) != Fraction(1, 2), (du, k)
                expect.append((k, math.floor(exact + Fraction(1, 2))))
            assert lm.ghost_offsets(du, cs_set) == expect, (cs_set, du)
    print("ghost offsets: exact against rational rounding for du 1 to 419")


def reference_restricted(desc, profile, entry, du, sign, starts, base):
    """Section 7.11.3 bin by bin, in plain integers."""
    terms = TERMS[desc.cs_set]
    offset = {k: round(Fraction(k * du * POINTS, LONG)) for k in terms}
    order = sorted(terms, key=lambda k: (abs(k), k > 0))
    power = [int(x) for x in profile]
    peaks = []
    for start in starts:
        best = None
        for n in range(POINTS):
            w = (n * LONG + start * POINTS) % SPAN
            if w >= desc.ncs * POINTS:
                continue
            metric = sum(power[(n + offset[k]) % POINTS] for k in terms)
            if best is None or metric > best[0] or (metric == best[0] and w < best[1]):
                best = (metric, w, n)
        metric, _, n = best
        k_star = max(order, key=lambda k: power[(n + offset[k]) % POINTS])
        moved = (n + offset[k_star]) % POINTS
        timing = ((moved * LONG + start * POINTS) - k_star * du * POINTS) % SPAN
        peaks.append((metric, n, k_star, timing))
    window = set()
    for _, n, _, _ in peaks:
        for k in terms:
            for d in range(-desc.window, desc.window + 1):
                window.add((n + offset[k] + d) % POINTS)
    n_out = POINTS - len(window)
    noise = sum(power[n] for n in range(POINTS) if n not in window)
    found = []
    for v, (metric, _, k_star, timing) in enumerate(peaks):
        if base + v < desc.preambles \
                and metric * n_out * 256 > desc.threshold * len(terms) * noise:
            found.append((base + v, entry, v, timing, n_out, metric, noise, sign * k_star))
    return found, noise, n_out


def detection_tuples(found):
    return [(d.preamble, d.root_entry, d.shift, d.timing, d.n_out, d.peak, d.noise, d.ghost)
            for d in found]


def restricted_desc(cs_set, ncs, **fields):
    base = dict(tag=1, lra=1, streams_log2=0, symbols=1, ncoh=1, groups=1, roots=[1],
                ncs=ncs, shifts=0, preambles=64, threshold=0, window=2, cs_set=cs_set)
    base.update(fields)
    return lm.Descriptor(**base)


def check_restricted_detection():
    rng = np.random.default_rng(41)
    compared = 0
    for trial in range(96):
        label, cs_set, table = RESTRICTED_TABLES[trial % 4]
        ncs = int(rng.choice(table))
        u = int(rng.integers(1, LONG))
        du, sign = lm.shift_distance(u)
        starts = lm.shift_plan(du, ncs, cs_set)
        if not starts:
            continue
        top = (4, 64, 1 << 30)[trial % 3]
        profile = rng.integers(0, top, POINTS).astype(np.int64)
        desc = restricted_desc(cs_set, ncs, window=int(rng.integers(0, 16)),
                               threshold=int(rng.integers(0, 1 << 16)) if trial % 2 else 256,
                               preambles=int(rng.integers(1, 65)))
        base = int(rng.integers(0, 64))
        got = lm.detect_root_restricted(desc, profile, 5, du, sign, starts, base)
        expect = reference_restricted(desc, profile, 5, du, sign, starts, base)
        assert (detection_tuples(got[0]),) + got[1:] == expect, (label, ncs, u, trial)
        compared += 1
    print(f"restricted detection: {compared} random profiles match a bin-by-bin reference")

    # threshold scaled by the term count: M x 256 against THRESHOLD x T on a flat floor
    for cs_set in (lm.CS_TYPE_A, lm.CS_TYPE_B):
        terms = len(TERMS[cs_set])
        du, sign = lm.shift_distance(5)
        starts = lm.shift_plan(du, 26, cs_set)
        profile = np.ones(POINTS, dtype=np.int64)
        lag = 10 - starts[0]
        profile[round(lag * POINTS / LONG) % POINTS] += 100 * terms - terms
        for threshold, count in ((25600, 0), (25599, 1), (256, 1), (255, len(starts))):
            desc = restricted_desc(cs_set, 26, threshold=threshold, window=0)
            found = lm.detect_root_restricted(desc, profile, 0, du, sign, starts, 0)[0]
            assert len(found) == count, (cs_set, threshold, len(found))
            assert all(d.peak == 100 * terms for d in found[:1])
    print("restricted threshold: M x n_out x 256 against THRESHOLD x T x S, strict")

    # ghost term ties in the order 0, -1, +1
    du, sign = lm.shift_distance(5)
    starts = lm.shift_plan(du, 26, lm.CS_TYPE_A)
    offset = dict(lm.ghost_offsets(du, lm.CS_TYPE_A))
    peak_bin = round((6 - starts[1]) * POINTS / LONG) % POINTS
    for loaded, k_star in (((-1, 0, 1), 0), ((-1, 1), -1), ((1,), 1)):
        profile = np.zeros(POINTS, dtype=np.int64)
        for k in loaded:
            profile[(peak_bin + offset[k]) % POINTS] = 1000
        desc = restricted_desc(lm.CS_TYPE_A, 26, window=0)
        found = lm.detect_root_restricted(desc, profile, 0, du, sign, starts, 0)[0]
        zone = next(d for d in found if d.shift == 1)
        assert zone.ghost == sign * k_star and zone.peak == 1000 * len(loaded), (loaded, zone)
    print("restricted ghost term: ties resolved in the order 0, -1, +1")


def check_restricted_timing():
    worst = 0.0
    cases = 0
    for cs_set, ncs in ((lm.CS_TYPE_A, 15), (lm.CS_TYPE_A, 46), (lm.CS_TYPE_A, 137),
                        (lm.CS_TYPE_B, 15), (lm.CS_TYPE_B, 55), (lm.CS_TYPE_B, 97)):
        roots = [u for u in range(1, LONG) if lm.shift_plan(lm.shift_distance(u)[0], ncs, cs_set)]
        for u in roots[::max(1, len(roots) // 6)] + [LONG - roots[0]]:
            du, sign = lm.shift_distance(u)
            starts = lm.shift_plan(du, ncs, cs_set)
            offset = dict(lm.ghost_offsets(du, cs_set))
            for v in sorted({0, len(starts) // 2, len(starts) - 1}):
                for k in TERMS[cs_set]:
                    delay = 1.0 + (ncs - 2.0) * ((u * 7 + v * 3 + k) % 10 + 0.37) / 10.0
                    lag = delay - starts[v] + k * du
                    profile = np.ones(POINTS, dtype=np.int64)
                    profile[round(lag * POINTS / LONG) % POINTS] = 1 << 30
                    desc = restricted_desc(cs_set, ncs, window=1)
                    found = lm.detect_root_restricted(desc, profile, 0, du, sign, starts, 0)[0]
                    zone = next(d for d in found if d.shift == v)
                    error = (zone.timing - delay * POINTS + SPAN / 2) % SPAN - SPAN / 2
                    worst = max(worst, abs(error) / POINTS)
                    assert abs(error) <= POINTS / 2, (cs_set, ncs, u, v, k, error / POINTS)
                    assert zone.ghost == sign * k, (cs_set, ncs, u, v, k, zone.ghost)
                    assert offset[k] == round(Fraction(k * du * POINTS, LONG))
                    cases += 1
    print(f"restricted timing: {cases} impulses at every ghost term, worst error "
          f"{worst:.3f} samples (limit 0.5), ghost position s x k")


def roots_with_zones(ncs, cs_set):
    """Roots of the set grouped by their zone count."""
    by_zones = {}
    for u in range(1, LONG):
        zones = len(lm.shift_plan(lm.shift_distance(u)[0], ncs, cs_set))
        by_zones.setdefault(zones, []).append(u)
    return by_zones


def check_root_walk():
    share = len(roots_with_zones(137, lm.CS_TYPE_B)[0]) / (LONG - 1)
    print(f"root walk: {100 * share:.1f}% of the roots give no shift at NCS 137 of type B")
    by_zones = roots_with_zones(68, lm.CS_TYPE_B)
    empty = by_zones[0]
    one, two = by_zones[1][0], by_zones[2][0]
    cases = (
        # roots, preambles, walked entries, bases, searched, short
        ([empty[0], one, empty[1], two, one], 3, [0, 1, 2, 3], [0, 0, 1, 1], 3, 0),
        ([empty[0], one, empty[1], two, one], 4, [0, 1, 2, 3, 4], [0, 0, 1, 1, 3], 4, 0),
        ([empty[0], one, empty[1], two, one], 5, [0, 1, 2, 3, 4], [0, 0, 1, 1, 3], 4, 1),
        ([two, one], 1, [0], [0], 1, 0),
        ([two, one], 2, [0], [0], 2, 0),
        ([empty[0], empty[1], empty[2]], 1, [0, 1, 2], [0, 0, 0], 0, 1),
        ([one] * 64, 64, list(range(64)), list(range(64)), 64, 0),
        ([one] * 63 + [empty[0]], 64, list(range(64)), list(range(63)) + [63], 63, 1),
    )
    for roots, preambles, entries, bases, searched, short in cases:
        desc = restricted_desc(lm.CS_TYPE_B, 68, roots=roots, preambles=preambles)
        walked, got_searched, got_short = lm.root_walk(desc)
        assert [w.r for w in walked] == entries, (roots, preambles)
        assert [w.base for w in walked] == bases, (roots, preambles)
        assert [w.u for w in walked] == roots[:len(entries)]
        for w in walked:
            du, sign = lm.shift_distance(w.u)
            assert (w.du, w.s, w.starts) == (du, sign, lm.shift_plan(du, 68, lm.CS_TYPE_B))
        assert (got_searched, got_short) == (searched, short), (roots, preambles)
    print("root walk: skipped roots, end on PREAMBLES and on the list end, searched and short")


def preamble_rows(desc, u, start, delay, offset, amplitude=6000.0):
    """One stream and symbol of a root u preamble with shift start, delay and offset."""
    spectrum = fm.zc_exact(u, LONG)
    k = np.arange(LONG)
    spectrum = spectrum * np.exp(2j * math.pi * k * (start - delay) / LONG)
    row = np.zeros(4 * desc.row_beats, dtype=complex)
    for index in range(LONG):
        if 0 <= desc.kbar + index + offset < row.size:
            row[desc.kbar + index + offset] = spectrum[index]
    row *= amplitude / np.max(np.abs(row))
    beats = []
    for b in range(desc.row_beats):
        data = 0
        for j in range(4):
            value = row[4 * b + j]
            data |= (int(round(value.real)) & 0xFFFF) << (32 * j)
            data |= (int(round(value.imag)) & 0xFFFF) << (32 * j + 16)
        beats.append((data, 0))
    return {(0, 0): beats}


def decode_header(record):
    searched = ((record >> 46) & 0x3) | (((record >> 61) & 0x7) << 2) \
        | (((record >> 78) & 0x3) << 5)
    return dict(kind=record & 0xF, status=(record >> 4) & 0xF, tag=(record >> 8) & 0xFF,
                seq=(record >> 16) & 0xFFFF, ndet=(record >> 32) & 0x7F,
                flags=(record >> 40) & 0x3F, sat_beats=(record >> 48) & 0x1FFF,
                searched=searched, cov_exp=(record >> 64) & 0xFF, f_max=(record >> 72) & 0x1F,
                cov_src=(record >> 77) & 1, noise_mant=(record >> 80) & 0xFFFFFF,
                noise_exp=(record >> 104) & 0x3F, cs_set=(record >> 110) & 0x3,
                noise_bins=record >> 112)


def decode_detection(record):
    ghost = (record >> 4) & 0x7
    return dict(kind=record & 0xF, ghost=ghost - 8 if ghost & 4 else ghost,
                preamble=(record >> 8) & 0xFF, entry=(record >> 16) & 0x7F,
                shift=(record >> 24) & 0x7F, timing=(record >> 32) & 0xFFFFF,
                n_out=(record >> 52) & 0x7FF, peak_mant=(record >> 64) & 0xFFFFFF,
                peak_exp=(record >> 88) & 0x3F, noise_mant=(record >> 96) & 0xFFFFFF,
                noise_exp=(record >> 120) & 0x3F)


def check_restricted_occasion():
    # a user at every ghost term of a walk with a skipped root
    for cs_set, ncs in ((lm.CS_TYPE_A, 46), (lm.CS_TYPE_B, 26)):
        by_zones = roots_with_zones(ncs, cs_set)
        skipped = by_zones[0][0]
        mirror = max(u for zones, roots in by_zones.items() if zones >= 3 for u in roots)
        other = min(u for zones, roots in by_zones.items() if zones >= 2 for u in roots)
        for user, k in [(u, k) for u in (mirror, LONG - mirror) for k in TERMS[cs_set]]:
            du, sign = lm.shift_distance(user)
            starts = lm.shift_plan(du, ncs, cs_set)
            frequency = sign * k
            desc = restricted_desc(cs_set, ncs, kbar=12, roots=[skipped, other, user, other],
                                   threshold=2048, window=3)
            walked, searched, short = lm.root_walk(desc)
            delay = 7.6
            rows = preamble_rows(desc, user, starts[2], delay, frequency)
            res = lm.process_packet(desc, rows)
            res_keep = lm.process_occasion(
                desc, {key: [lm.store_beat(d, e, lm.fit_lanes(desc, b))[:2]
                             for b, (d, e) in enumerate(beats)] for key, beats in rows.items()},
                keep_profiles=True)
            correlated = [w for w in walked if w.starts]
            assert len(res_keep.profiles) == len(correlated) == 3
            noise_sum = noise_bins = 0
            expect = []
            for w, profile in zip(correlated, res_keep.profiles):
                found, noise, n_out = reference_restricted(desc, profile, w.r, w.du, w.s,
                                                           w.starts, w.base)
                expect += found
                noise_sum += noise
                noise_bins += n_out
            assert detection_tuples(res.detections) == sorted(expect)
            assert (res.noise_sum, res.noise_bins) == (noise_sum, noise_bins)
            assert (res.searched, res.roots_short, res.cs_set) == (searched, short, cs_set)
            user_base = next(w.base for w in walked if w.r == 2)
            hit = next(d for d in res.detections if d.preamble == user_base + 2)
            assert hit.ghost == frequency, (cs_set, k, hit)
            assert abs(hit.timing / POINTS - delay) <= 0.5, (cs_set, k, hit.timing / POINTS)

            records = lm.report_records(res, desc.tag, 9)
            header = decode_header(records[0])
            assert header["searched"] == searched and header["cs_set"] == cs_set
            assert header["flags"] >> 4 & 1 == short and header["ndet"] == len(records) - 1
            for record, d in zip(records[1:], res.detections):
                fields = decode_detection(record)
                assert (fields["ghost"], fields["preamble"], fields["shift"]) \
                    == (d.ghost, d.preamble, d.shift)
    print("restricted occasion: a preamble at every ghost term found with its position "
          "and timing, skipped roots not correlated")

    # no correlated root gives a header alone
    by_zones = roots_with_zones(137, lm.CS_TYPE_B)
    desc = restricted_desc(lm.CS_TYPE_B, 137, roots=by_zones[0][:3], preambles=4)
    rows = preamble_rows(desc, by_zones[1][0], 0, 3.0, 0)
    res = lm.process_packet(desc, rows)
    records = lm.report_records(res, desc.tag, 4)
    header = decode_header(records[0])
    assert len(records) == 1 and header["status"] == lm.STATUS_OK
    assert header["flags"] == lm.FLAG_ROOTS_SHORT | res.flags and header["searched"] == 0
    assert header["noise_mant"] == header["noise_exp"] == header["noise_bins"] == 0
    assert header["cs_set"] == lm.CS_TYPE_B and header["f_max"] == res.f_max
    assert header["cov_exp"] == res.cov_exp & 0xFF and res.cov_exp != 0
    print("restricted occasion without a correlated root: header alone, roots short, "
          "no noise figure")


def old_header(status, tag, seq, ndet, flags, sat_beats, cov_exp, f_max, cov_src, noise_sum,
               noise_bins):
    """Header layout of the unrestricted release."""
    e = max(0, noise_sum.bit_length() - 24) if noise_sum > 0 else 0
    rec = 1 | (status << 4) | ((tag & 0xFF) << 8) | ((seq & 0xFFFF) << 16)
    rec |= (ndet & 0x7F) << 32 | (flags & 0x2F) << 40 | min(sat_beats, 0xFFFF) << 48
    rec |= (cov_exp & 0xFF) << 64 | (f_max & 0x1F) << 72 | (cov_src & 1) << 77
    return rec | (noise_sum >> e) << 80 | e << 104 | noise_bins << 112


def check_restricted_records():
    rng = np.random.default_rng(43)
    for _ in range(400):
        fields = dict(status=int(rng.integers(0, 10)), tag=int(rng.integers(0, 256)),
                      seq=int(rng.integers(0, 1 << 16)), ndet=int(rng.integers(0, 65)),
                      flags=int(rng.integers(0, 64)) & 0x2F,
                      sat_beats=int(rng.integers(0, 6913)), cov_exp=int(rng.integers(-128, 128)),
                      f_max=int(rng.integers(0, 32)), cov_src=int(rng.integers(0, 2)),
                      noise_sum=int(rng.integers(0, 1 << 59, dtype=np.uint64)) >> int(
                          rng.integers(0, 59)),
                      noise_bins=int(rng.integers(0, 1 << 16)))
        plain = lm.header_record(**fields)
        assert plain == old_header(**fields)
        extra = dict(roots_short=int(rng.integers(0, 2)), searched=int(rng.integers(0, 65)),
                     cs_set=int(rng.integers(0, 3)))
        record = lm.header_record(**fields, **extra)
        decoded = decode_header(record)
        nm, ne = lm.power_fields(fields["noise_sum"])
        assert decoded == dict(
            kind=1, status=fields["status"], tag=fields["tag"], seq=fields["seq"],
            ndet=fields["ndet"], flags=fields["flags"] | extra["roots_short"] << 4,
            sat_beats=fields["sat_beats"], searched=extra["searched"],
            cov_exp=fields["cov_exp"] & 0xFF, f_max=fields["f_max"],
            cov_src=fields["cov_src"], noise_mant=nm, noise_exp=ne, cs_set=extra["cs_set"],
            noise_bins=fields["noise_bins"])
        assert record ^ plain == record & ((3 << 46) | (7 << 61) | (3 << 78) | (3 << 110)
                                           | (1 << 44))

        d = lm.Detection(int(rng.integers(0, 64)), int(rng.integers(0, 64)),
                         int(rng.integers(0, 18)), int(rng.integers(0, SPAN)),
                         int(rng.integers(0, 1024)), int(rng.integers(0, 5 << 43)),
                         int(rng.integers(0, 1 << 53)), int(rng.integers(-2, 3)))
        record = lm.detection_record(d)
        decoded = decode_detection(record)
        pm, pe = lm.power_fields(d.peak)
        nm, ne = lm.power_fields(d.noise)
        assert decoded == dict(kind=2, ghost=d.ghost, preamble=d.preamble, entry=d.root_entry,
                               shift=d.shift, timing=d.timing, n_out=d.n_out, peak_mant=pm,
                               peak_exp=pe, noise_mant=nm, noise_exp=ne)
        used = 0xF | 0x7 << 4 | 0xFF << 8 | 0x7F << 16 | 0x7F << 24 | 0xFFFFF << 32 \
            | 0x7FF << 52 | ((1 << 30) - 1) << 64 | ((1 << 30) - 1) << 96
        assert record & ~used == 0
        if d.ghost == 0:
            plain_d = lm.Detection(*[getattr(d, name) for name in
                                     ("preamble", "root_entry", "shift", "timing", "n_out",
                                      "peak", "noise")])
            assert lm.detection_record(plain_d) == record

    # an unrestricted occasion leaves every field of the restricted sets at zero
    desc = lm.Descriptor(tag=1, streams_log2=1, symbols=2, ncoh=2, groups=1, roots=[5, 7],
                         shifts=3, ncs=40, preambles=5, window=2, threshold=1 << 10)
    res = lm.process_packet(desc, random_rows(np.random.default_rng(45), desc))
    records = lm.report_records(res, desc.tag, 3)
    header = decode_header(records[0])
    assert header["searched"] == header["cs_set"] == header["flags"] >> 4 & 1 == 0
    assert records[0] == old_header(lm.STATUS_OK, 1, 3, len(res.detections), res.flags,
                                    res.sat_beats, res.cov_exp, res.f_max, res.cov_src,
                                    res.noise_sum, res.noise_bins)
    assert all(decode_detection(r)["ghost"] == 0 for r in records[1:]) and len(records) > 1
    print("report records: header and detection fields round trip, unrestricted layout "
          "unchanged")


def check_push_restricted():
    def reason(**fields):
        base = dict(tag=3, lra=1, kbar=0, streams_log2=0, symbols=1, ncoh=1, groups=1,
                    roots=[5], ncs=26, shifts=0, preambles=64, cs_set=lm.CS_TYPE_A)
        base.update(fields)
        return lm.push_check(lm.Descriptor(**base), 16, 0, 1)

    # limits of reason 13
    assert [reason(cs_set=value) for value in (0, 1, 2, 3)] == [8, 0, 0, 13]
    assert reason(cs_set=3, shifts=1, ncs=26, preambles=1) == 13
    assert reason(lra=0) == 13 and reason(lra=0, cs_set=0, shifts=1, ncs=0, preambles=1) == 0
    assert [reason(ncs=value) for value in (0, 14, 15, 16)] == [13, 13, 0, 0]
    assert [reason(ncs=value) for value in (838, 839, 840, 1023)] == [0, 0, 13, 13]
    assert [reason(cs_set=2, ncs=value) for value in (14, 15, 839, 840)] == [13, 0, 0, 13]
    assert reason(symbols=2, ncoh=1, groups=2) == 0
    assert reason(symbols=2, ncoh=2, groups=1) == 13
    assert reason(symbols=2, ncoh=0, groups=2) == 5

    # SHIFTS and ROOTS x SHIFTS do not apply to a restricted set
    assert reason(shifts=0, preambles=64) == 0 and reason(cs_set=2, shifts=127) == 0
    assert [reason(preambles=value) for value in (0, 1, 64, 65)] == [9, 0, 0, 9]
    assert reason(cs_set=0, shifts=1, ncs=26, preambles=2) == 9
    assert reason(cs_set=0, shifts=33, ncs=26, preambles=1) == 8

    # every other reason comes first
    assert reason(cs_set=3, load=20000) == 10
    assert reason(ncs=14, cov_src=lm.COV_FREE, streams_log2=4, symbols=1) == 12
    assert lm.push_check(lm.Descriptor(tag=3, lra=1, roots=[5], ncs=14, preambles=1,
                                       cs_set=1), 16, 0, 1, queued_tags={3}) == 11
    assert lm.REJECT_NAMES[13] == "CS_SET" and len(lm.REJECT_NAMES) == 15
    desc = lm.Descriptor(cs_set=3)
    assert desc.registers()[0] >> 30 == 3
    print("push check: CS_SET at each limit, SHIFTS and PREAMBLES of the restricted sets")


def check_restricted_time():
    scans = []
    for _, cs_set, table in RESTRICTED_TABLES:
        for ncs in table:
            desc = restricted_desc(cs_set, ncs)
            most = max(len(lm.shift_plan(du, ncs, cs_set)) for du in range(1, 420))
            scans.append(lm.restricted_scan_cycles(desc, most))
    assert max(scans) < 2048, max(scans)
    print(f"restricted scan: longest {max(scans)} cycles, below the 2,048-cycle correlation "
          f"of the small build at full stream count")
    by_zones = roots_with_zones(26, lm.CS_TYPE_A)
    roots = [by_zones[0][0]] + by_zones[7][:3] + by_zones[0][1:3]
    prep = sum(lm.root_prep_cycles(u, LONG) for u in roots[:2])
    for num_streams, lanes in ((16, 2), (4, 1)):
        for log2, symbols in ((0, 1), (num_streams.bit_length() - 1, 2)):
            desc = restricted_desc(lm.CS_TYPE_A, 26, roots=roots, streams_log2=log2,
                                   symbols=symbols, groups=symbols, preambles=64)
            times = lm.phase_times(desc, num_streams, lanes)
            transform = symbols * -(-(1 << log2) // lanes) * 256
            scan = lm.restricted_scan_cycles(desc, 7)
            walk = transform + 3 * scan if scan > transform else 3 * transform + scan
            assert times["correlation"] == prep + 469 + walk, (times, prep, walk)
            assert times["report"] == 4 * 22 + 48 and "transform" not in times
            print(f"restricted time, {num_streams} streams, {1 << log2} x {symbols}: "
                  f"{lm.time_estimate(desc, num_streams, lanes)} cycles, "
                  f"correlation phase {times['correlation']}")


def check_restricted():
    check_push_restricted()
    check_ghost_offsets()
    check_restricted_records()
    check_root_walk()
    check_restricted_detection()
    check_restricted_timing()
    check_restricted_occasion()
    check_restricted_time()
    check_shift_plans()


# ----------------------------------------------------------------------------
# Beam mode
# ----------------------------------------------------------------------------


def half_even(value):
    """Nearest integer to a Fraction, an exact half going to the even neighbour."""
    low = math.floor(value)
    rest = value - low
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and low % 2):
        return low + 1
    return low


def reference_word(stored, stored_exp, first, samples, tuser_exp, weight, fit_mask):
    """Section 2.5 in exact rational arithmetic, written apart from the model."""
    wr, wi = weight
    product = []
    for j in range(4):
        xr, xi = samples[2 * j], samples[2 * j + 1]
        product.append(half_even(Fraction(wr * xr - wi * xi, 1 << 15)))
        product.append(half_even(Fraction(wr * xi + wi * xr, 1 << 15)))
    if first:
        top, total = tuser_exp, product
    else:
        top = max(stored_exp, tuser_exp)

        def align(v, shift):
            return v if shift == 0 else half_even(Fraction(v, 1 << shift))

        total = [align(s, top - stored_exp) + align(p, top - tuser_exp)
                 for s, p in zip(stored, product)]
    fit = [total[2 * j + k] for j in range(4) if fit_mask[j] for k in range(2)]
    h = 0
    while any(not -(1 << (14 + h)) <= v < (1 << (14 + h)) for v in fit):
        h += 1

    def store(v):
        v = v if h == 0 else half_even(Fraction(v, 1 << h))
        return min(max(v, -16384), 16383)

    return [store(v) for v in total], top + h


def random_weight(rng):
    pick = int(rng.integers(0, 6))
    if pick == 0:
        return (0, 0)
    if pick == 1:
        return tuple(int(v) for v in rng.choice([-32768, 32767], 2))
    return tuple(int(v) for v in rng.integers(-32768, 32768, 2))


def random_parts(rng, count, bits=16):
    parts = rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), count)
    edge = rng.random(count) < 0.1
    parts[edge] = rng.choice([-(1 << (bits - 1)), (1 << (bits - 1)) - 1], int(edge.sum()))
    return [int(v) for v in parts]


def check_beam_word(trials=200):
    """Every exponent difference of -24 to +24 against the rational reference."""
    rng = np.random.default_rng(41)
    cases = 0
    rises = 0
    saturated = 0
    for diff in range(-24, 25):
        for _ in range(trials):
            base = int(rng.integers(0, 4))
            stored_exp, tuser_exp = (base + diff, base) if diff >= 0 else (base, base - diff)
            stored = random_parts(rng, 8, 15)
            samples = random_parts(rng, 8, 16)
            weight = random_weight(rng)
            fit = [bool(v) for v in rng.integers(0, 2, 4)] if rng.random() < 0.3 \
                else [True] * 4
            first = rng.random() < 0.1
            got = lm.beam_accumulate_word(stored, stored_exp, first, samples, tuser_exp,
                                          weight, fit)
            want = reference_word(stored, stored_exp, first, samples, tuser_exp, weight, fit)
            assert got == want, (diff, stored, stored_exp, first, samples, tuser_exp, weight,
                                 fit, got, want)
            mant, exponent = got
            assert all(-16384 <= v <= 16383 for v in mant)
            assert exponent >= tuser_exp and (first or exponent >= stored_exp)
            assert exponent <= max(tuser_exp, -1 if first else stored_exp) + 3
            rises += exponent > max(tuser_exp, -1 if first else stored_exp)
            saturated += 16383 in mant
            cases += 1
    print(f"beam accumulate: {cases} words over exponent differences -24 to +24 equal to "
          f"the rational reference, {rises} exponent rises, {saturated} with a part at 16383")


def word_value(mant, exponent):
    return [Fraction(v) * (1 << exponent) for v in mant]


def check_beam_limits():
    """Full scale, zero weights, the saturation edge and the exponent bound of 24."""
    # the rounding edge: a product of 65535 needs h = 2 and saturates to 16383
    mant, exponent = lm.beam_accumulate_word([0] * 8, 0, True, [-32768, 32767] * 4, 7,
                                             (-32768, -32768))
    assert mant == [16383, 0] * 4 and exponent == 9, (mant, exponent)
    # the Q part reaches 65536 when every operand part is -32768
    extremes = [(a, b) for a in (-32768, 32767) for b in (-32768, 32767)]
    products = [lm.beam_product(x, w) for x in extremes for w in extremes]
    assert max(p[0] for p in products) == 65535 and min(p[0] for p in products) == -65535
    assert max(p[1] for p in products) == 65536 and min(p[1] for p in products) == -65534
    assert lm.beam_product((-32768, -32768), (-32768, -32768)) == (0, 65536)
    assert lm.beam_product((-32768, 32767), (-32768, -32768)) == (65535, 1)
    assert lm.beam_accumulate_word([0] * 8, 0, True, [-32768] * 8, 0,
                                   (-32768, -32768)) == ([0, 8192] * 4, 3)

    # ties at the product, the alignment and the fit go to the even neighbour
    tied = lm.beam_accumulate_word([100, -20, 7, 11, 0, 9, 16383, 4], 6, False,
                                   [1, 5, 2, 6, -1, -3, 4, 2], 5, (16384, 0))
    assert tied == ([50, -10, 4, 6, 0, 4, 8192, 2], 7), tied

    # zero weights keep zero mantissas at the largest row exponent
    rng = np.random.default_rng(43)
    for fit in ([True] * 4, [False] * 4, [True, False, False, True]):
        mant, exponent = [0] * 8, None
        top = 0
        for k, e in enumerate(rng.integers(0, 16, 20)):
            mant, exponent = lm.beam_accumulate_word(mant, exponent, k == 0,
                                                     random_parts(rng, 8), int(e), (0, 0), fit)
            top = max(top, int(e))
            assert mant == [0] * 8 and exponent == top

    # coherent full scale over 64 ports at TUSER exponent 15 stays within 24
    worst = 0
    for trial in range(200):
        mant, exponent = [0] * 8, None
        w = (-32768, -32768)
        for p in range(64):
            if trial < 2:
                samples = [-32768] * 8 if trial == 0 else [32767, -32768] * 4
                weight = w
            else:
                samples = [int(v) for v in rng.choice([-32768, 32767], 8)]
                weight = tuple(int(v) for v in rng.choice([-32768, 32767], 2))
            e = 15 if trial < 100 else int(rng.integers(13, 16))
            before = exponent
            mant, exponent = lm.beam_accumulate_word(mant, exponent, p == 0, samples, e, weight)
            assert before is None or exponent >= before
        worst = max(worst, exponent)
    assert worst <= lm.BEAM_EXP_MAX, worst
    print(f"beam limits: product parts in [-65535, 65535] (I) and [-65534, 65536] (Q), "
          f"saturation edge, zero weights, largest word exponent {worst} over 64 full-scale "
          f"ports (bound {lm.BEAM_EXP_MAX})")


def pack_parts(parts):
    data = 0
    for j, p in enumerate(parts):
        data |= (int(p) & 0xFFFF) << (16 * j)
    return data


def random_port_rows(rng, desc, order="random", scale=None):
    """Port rows of random block-floating-point data in the named arrival order."""
    rows = []
    beats = desc.row_beats
    for s in range(desc.symbols):
        for p in range(desc.ports):
            bits = int(rng.integers(9, 17)) if scale is None else scale
            top = 1 << (bits - 1)
            parts = rng.integers(-top, top, (beats, 8))
            edge = rng.random((beats, 8)) < 0.1
            parts[edge] = rng.choice([-top, top - 1], int(edge.sum()))
            raw = parts.astype("<i2").tobytes()
            data = [int.from_bytes(raw[16 * k:16 * k + 16], "little") for k in range(beats)]
            exps = rng.integers(0, 16, beats).tolist()
            rows.append(((p, s), list(zip(data, exps))))
    if order == "random":
        rows = [rows[i] for i in rng.permutation(len(rows))]
    elif order == "weakest":
        rows.sort(key=lambda item: max(e for _, e in item[1]))
    return rows


def float_beams(desc, weights, port_rows):
    """y_b = sum over p of W[b][p] x_p in float64, shape (symbols, beams, row)."""
    x = np.zeros((desc.symbols, desc.ports, 4 * desc.row_beats), dtype=complex)
    for (p, s), beats in port_rows:
        raw = b"".join(data.to_bytes(16, "little") for data, _ in beats)
        parts = np.frombuffer(raw, dtype="<i2").astype(float).reshape(-1, 4, 2)
        scale = 2.0 ** np.array([e for _, e in beats], dtype=float)[:, None]
        x[s, p] = ((parts[..., 0] + 1j * parts[..., 1]) * scale).reshape(-1)
    w = np.array([[complex(*weights[b][p]) for p in range(desc.ports)]
                  for b in range(desc.streams)]) / 32768.0
    return np.einsum("bp,spk->sbk", w, x)


def check_beam_row():
    """The vectorized row step against the word step."""
    rng = np.random.default_rng(47)
    for lra, kbar, cov_src in ((0, 5, 0), (0, 0, 1), (1, 25, 0)):
        desc = lm.Descriptor(lra=lra, kbar=kbar, cov_src=cov_src, streams_log2=2)
        beats = desc.row_beats
        fit = np.array([lm.fit_lanes(desc, b) for b in range(beats)], dtype=bool)
        re = rng.integers(-16384, 16384, (4, beats, 4))
        im = rng.integers(-16384, 16384, (4, beats, 4))
        ex = rng.integers(0, 25, (4, beats))
        for first in (True, False):
            data = [pack_parts(random_parts(rng, 8)) for _ in range(beats)]
            exps = [int(v) for v in rng.integers(0, 16, beats)]
            weights = [random_weight(rng) for _ in range(4)]
            out = lm.beam_accumulate_row(re, im, ex, first, data, exps,
                                         [w[0] for w in weights], [w[1] for w in weights], fit)
            for b in range(4):
                for k in range(beats):
                    stored = [int(v) for pair in zip(re[b, k], im[b, k]) for v in pair]
                    want = lm.beam_accumulate_word(stored, int(ex[b, k]), first,
                                                   lm.beat_samples(data[k]), exps[k],
                                                   weights[b], fit[k])
                    got = ([int(v) for pair in zip(out[0][b, k], out[1][b, k]) for v in pair],
                           int(out[2][b, k]))
                    assert got == want, (lra, kbar, first, b, k, got, want)
    print("beam accumulate: vectorized row step equal to the word step")


def check_beam_float(trials=2):
    """Stored beams against float64 beams, within 2 P lsb of the final word exponent.

    Each row step rounds the product (at most 1/2 lsb of its exponent), the
    smaller side of the sum (1/2 lsb of the larger exponent) and the fit step
    (1 lsb of the new exponent, saturation at 16383 included). No exponent
    exceeds the final one, so P rows give at most 2 P lsb of the final word.
    """
    rng = np.random.default_rng(53)
    worst = 0.0
    rms_worst = 0.0
    count = 0
    shapes = ((1, 1, 0, 0, 2), (2, 2, 0, 1, 3), (4, 2, 0, 0, 2), (6, 4, 0, 0, 1),
              (5, 4, 1, 0, 2), (3, 3, 1, 1, 2), (6, 2, 0, 1, 2))
    for ports_log2, streams_log2, lra, cov_src, symbols in shapes:
        for trial in range(trials):
            for order in ("natural", "random", "weakest"):
                desc = lm.Descriptor(lra=lra, kbar=int(rng.integers(0, 6 if lra == 0 else 26)),
                                     streams_log2=streams_log2, ports_log2=ports_log2,
                                     symbols=symbols, ncoh=symbols, groups=1, cov_src=cov_src)
                weights = [[random_weight(rng) for _ in range(desc.ports)]
                           for _ in range(desc.streams)]
                port_rows = random_port_rows(rng, desc, order)
                rows, stream_exp = lm.form_beams(desc, weights, port_rows)
                ref = float_beams(desc, weights, port_rows)
                fit = np.array([lm.fit_lanes(desc, b) for b in range(desc.row_beats)])
                bound = 2 * desc.ports
                errors = []
                for (b, s), words in rows.items():
                    mant = np.array([parts for parts, _ in words], dtype=float).reshape(-1, 4, 2)
                    unit = 2.0 ** np.array([e for _, e in words], dtype=float)[:, None]
                    want = ref[s, b].reshape(-1, 4)
                    err = np.maximum(np.abs(mant[..., 0] * unit - want.real),
                                     np.abs(mant[..., 1] * unit - want.imag)) / unit
                    err = err[fit]
                    errors.extend(err.tolist())
                    assert err.max(initial=0.0) <= bound, (desc, b, s, err.max(), bound)
                stream_max = [max(max(e for k, (_, e) in enumerate(rows[(b, s)])
                                      if desc.cov_src == lm.COV_FREE or fit[k].any())
                                  for s in range(desc.symbols)) for b in range(desc.streams)]
                assert stream_exp == stream_max, (stream_exp, stream_max)
                rms = math.sqrt(float(np.mean(np.square(errors))))
                assert rms <= 0.6 * math.sqrt(desc.ports), (rms, desc.ports)
                worst = max(worst, max(errors) / bound)
                rms_worst = max(rms_worst, rms / math.sqrt(desc.ports))
                count += 1
    print(f"beam forming against float64: {count} occasions, largest part error "
          f"{worst:.3f} of the 2 P lsb bound, rms at most {rms_worst:.3f} sqrt(P) lsb")


def beam_desc(**fields):
    base = dict(tag=9, streams_log2=2, ports_log2=3, symbols=2, ncoh=2, groups=1,
                roots=[25], ncs=13, shifts=4, preambles=4, load=64, retry_load=2048,
                window=2, threshold=600)
    base.update(fields)
    return lm.Descriptor(**base)


def write_set(block, wset, weights, ports):
    """Write W[b][p] of the first ports of a set through WADDR and WDATA, then WCMD."""
    assert not block.weight_write(lm.REG_WADDR, wset << 10)
    for p in range(ports):
        for b in range(block.num_streams):
            word = lm.weight_word(weights[b][p]) if b < len(weights) else 0
            assert not block.weight_write(lm.REG_WDATA, word)
    block.weight_write(lm.REG_WCMD, 1 << wset)


def packet_beats(desc, port_rows):
    out = []
    for (p, s), beats in port_rows:
        for data, e in beats:
            tuser = (p & 0xF) | (s << 4) | (desc.tag << 8) | (e << 16) | ((p >> 4) << 20)
            out.append([data, tuser, 0])
    out[-1][2] = 1
    return out


def check_weight_registers():
    for streams in (16, 4):
        regs = lm.WeightRegisters(streams)

        # address increment and wrap
        regs.write_waddr(0xFFFFFFFF)
        assert regs.waddr == (streams - 1) | (63 << 4) | (1 << 10)
        regs.read_wdata()
        assert regs.waddr == 0
        regs.write_waddr((streams - 1) | (5 << 4))
        regs.read_wdata()
        assert regs.fields() == (0, 6, 0)
        regs.write_waddr((streams - 1) | (63 << 4))
        regs.read_wdata()
        assert regs.fields() == (1, 0, 0)
        regs.write_waddr(0x12345, strobe=0x1)
        assert regs.waddr == (0x45 & ((streams - 1) | 0xF0)) | (1 << 10)

        # staging, strobes, store at the last beam, ready bits
        regs.write_waddr(3 << 4)
        regs.write_wcmd(3)
        assert regs.ready == [1, 1]
        assert not regs.write_wdata(0x11112222)
        assert regs.ready == [0, 1]
        assert not regs.write_wdata(0xAAAABBBB, strobe=0x6)
        assert regs.staging[:2] == [0x11112222, 0x00AABB00]
        for _ in range(streams - 2):
            assert not regs.write_wdata(0x7FFF8000)
        assert regs.written[0][3] and regs.staging == [0] * streams
        assert regs.memory[0][3][:2] == [0x11112222, 0x00AABB00]
        assert regs.read_wwritten(0) == 1 << 3 and regs.read_wwritten(1) == 0
        assert regs.fields() == (0, 4, 0)
        regs.write_wcmd(1, strobe=0)
        assert regs.ready == [0, 1]
        regs.write_wcmd(1)
        assert regs.ready == [1, 1]

        # partial port: the store writes zeros where no write came since the last store
        regs.write_waddr((streams - 1) | (40 << 4) | (1 << 10))
        regs.write_wdata(0x00010002)
        assert regs.written[1][40] and regs.memory[1][40] == [0] * (streams - 1) + [0x00010002]
        assert regs.read_wwritten(3) == 1 << 8 and regs.ready == [1, 0]

        # reads return memory, unwritten ports zero, and advance
        regs.write_waddr(3 << 4)
        assert regs.read_wdata() == 0x11112222 and regs.fields() == (0, 3, 1)
        regs.memory[0][9] = [0x12341234] * streams
        regs.write_waddr(9 << 4)
        assert regs.read_wdata() == 0
        assert regs.matrix(0)[0][3] == (0x2222, 0x1111) and regs.matrix(0)[0][9] == (0, 0)
        assert regs.matrix(0)[1][3] == (-0x4500, 0xAA)

        # a locked set refuses the write and keeps everything
        regs.write_waddr(7 << 4)
        regs.write_wdata(0x5)
        snapshot = (list(regs.staging), regs.waddr, list(regs.ready))
        regs.write_wcmd(1)
        assert regs.write_wdata(0x9, locks=(1, 0))
        assert (list(regs.staging), regs.waddr) == snapshot[:2] and regs.ready[0] == 1
        assert regs.read_wstatus((1, 0)) == 0b0101
        regs.write_waddr(1 << 10)
        assert not regs.write_wdata(0x9, locks=(1, 0))
    print("weight registers: address increment and wrap, staging with strobes, store at the "
          "last beam, written flags, ready bits and the refused write of a locked set")


def check_push_beam():
    ready = (1, 0)
    cases = (
        (dict(ports_log2=0, wset=1), (0, 0), 0),
        (dict(ports_log2=2, streams_log2=2), ready, 0),
        (dict(ports_log2=1, streams_log2=2), ready, 14),
        (dict(ports_log2=7, streams_log2=2), ready, 14),
        (dict(ports_log2=6, streams_log2=4), ready, 0),
        (dict(ports_log2=3, wset=1), ready, 14),
        (dict(ports_log2=3, wset=1), (0, 1), 0),
        (dict(ports_log2=3, cs_set=3), (0, 0), 13),
        (dict(ports_log2=6, streams_log2=4, cov_src=1, symbols=2, ncoh=2), (0, 0), 12),
    )
    for fields, weight_ready, reason in cases:
        desc = beam_desc(**fields)
        got = lm.push_check(desc, 16, 0, 1, weight_ready=weight_ready)
        assert got == reason, (fields, weight_ready, got, reason)
    assert lm.REJECT_NAMES[14] == "BEAM"
    desc = beam_desc(ports_log2=5, wset=1, threshold=0x1234, window=3)
    assert desc.registers()[2] == 0x1234 | (3 << 16) | (5 << 20) | (1 << 23)
    assert lm.header_record(0, 1, 0, wset=1) >> 39 & 1 == 1
    assert lm.header_record(0, 1, 0) >> 39 & 1 == 0
    print("push check: BEAM after CS_SET, DESC2 port count and weight set, header bit 39")


def check_beam_block():
    """Beam occasions through Block: registers, lock, rows, checks and reports."""
    rng = np.random.default_rng(59)
    block = lm.Block(16)
    desc = beam_desc(tag=0x31, ports_log2=5, streams_log2=2, wset=1)
    weights = [[random_weight(rng) for _ in range(64)] for _ in range(16)]

    # refused while not ready, lock only until the result is seen
    assert block.push(desc)[0] == 14 and block.locks() == (0, 1)
    assert not block.weight_write(lm.REG_WADDR, 1 << 10)
    assert block.weight_write(lm.REG_WDATA, 1)
    assert not block.weight_write(lm.REG_WADDR, 0)
    assert not block.weight_write(lm.REG_WDATA, 1)
    block.push_result_seen()
    assert block.locks() == (0, 0)
    write_set(block, 1, weights, 20)
    assert block.weights.read_wwritten(2) == (1 << 20) - 1
    reason, entry = block.push(desc)
    assert reason == 0 and block.locks() == (0, 1)
    assert block.weight_read(lm.REG_WSTATUS) == 0b1010
    block.weight_write(lm.REG_WADDR, 1 << 10)
    assert block.weight_write(lm.REG_WDATA, 5)
    assert block.weight_read(lm.REG_WADDR) == 1 << 10
    assert not block.weight_write(lm.REG_WCMD, 1)

    # ports 20 and up were never written and enter as zero
    port_rows = random_port_rows(rng, desc, "random")
    for data, tuser, last in packet_beats(desc, port_rows):
        block.beat(data, tuser, last)
    used = [[weights[b][p] if p < 20 else (0, 0) for p in range(64)] for b in range(16)]
    want = lm.process_beam_packet(desc, used, port_rows)
    assert entry.result.status == lm.STATUS_OK
    got_records = lm.report_records(entry.result, desc.tag, entry.seq)
    assert got_records == lm.report_records(want, desc.tag, entry.seq)
    assert (got_records[0] >> 39) & 1 == 1
    assert block.locks() == (0, 1)
    block.mark_reported(1)
    assert block.locks() == (0, 0)

    # the arrival order changes the stored beams
    natural = sorted(port_rows, key=lambda item: (item[0][1], item[0][0]))
    rows_a, _ = lm.form_beams(desc, used, port_rows)
    rows_b, _ = lm.form_beams(desc, used, natural)
    assert rows_a != rows_b

    # row checks with the port index, port_high ignored in direct mode
    def run(fields, mutate):
        blk = lm.Block(16)
        blk.weights.ready = [1, 1]
        d = beam_desc(tag=0x40, **fields)
        assert blk.push(d)[0] == 0
        rows = random_port_rows(rng, d, "natural", scale=12)
        beats = packet_beats(d, rows)
        beats = mutate(d, beats)
        for data, tuser, last in beats:
            blk.beat(data, tuser, last)
        return blk.entries[0].result

    row = 36
    assert run({}, lambda d, b: b).status == lm.STATUS_OK

    def port_at(beats, index, port):
        beats = [list(x) for x in beats]
        for k in range(index, index + row):
            beats[k][1] = (beats[k][1] & ~0x30000F) | (port & 0xF) | ((port >> 4) << 20)
        return beats

    assert run(dict(ports_log2=3), lambda d, b: port_at(b, row * 3, 8)).status \
        == lm.STATUS_ROW_RANGE
    assert run(dict(ports_log2=5), lambda d, b: port_at(b, row * 3, 33)).status \
        == lm.STATUS_ROW_RANGE
    assert run(dict(ports_log2=6, streams_log2=4, symbols=1, ncoh=1),
               lambda d, b: port_at(b, row * 3, 40)).status == lm.STATUS_ROW_DUP
    assert run(dict(ports_log2=3), lambda d, b: port_at(b, row * 9, 0)).status \
        == lm.STATUS_ROW_DUP
    def tlast_after_six(d, b):
        return b[:row * 6 - 1] + [b[row * 6 - 1][:2] + [1]]

    assert run(dict(ports_log2=3), tlast_after_six).status == lm.STATUS_ROWS_MISSING
    assert run(dict(ports_log2=3), lambda d, b: [x[:2] + [0] for x in b]
               + [b[0][:2] + [1]]).status == lm.STATUS_OVERRUN

    # the saturated count stops at 8191
    blk = lm.Block(16)
    blk.weights.ready = [1, 1]
    d = beam_desc(tag=0x50, ports_log2=6, streams_log2=4, symbols=12, ncoh=12)
    assert blk.push(d)[0] == 0
    full = pack_parts([32767, -5, 7, 0, 1, 2, 3, 4])
    beats = [[full, p & 0xF | (s << 4) | (d.tag << 8) | (15 << 16) | ((p >> 4) << 20), 0]
             for s in range(12) for p in range(64) for _ in range(36)]
    beats[-1][2] = 1
    for data, tuser, last in beats:
        blk.beat(data, tuser, last)
    res = blk.entries[0].result
    assert res.status == lm.STATUS_OK and res.sat_beats == lm.SAT_COUNT_MAX
    assert (lm.report_records(res, d.tag, 0)[0] >> 48) & 0x1FFF == 8191
    assert res.flags & lm.FLAG_INPUT_SAT

    # a dropped beam occasion releases its lock, reports no weight set
    blk = lm.Block(16)
    blk.weights.ready = [1, 1]
    d = beam_desc(tag=0x51, wset=1)
    assert blk.push(d)[0] == 0 and blk.locks() == (0, 1)
    rows = random_port_rows(rng, d, "natural", scale=12)
    for data, tuser, last in port_at(packet_beats(d, rows), 0, 9)[:row]:
        blk.beat(data, tuser, last)
    res = blk.entries[0].result
    assert res.status == lm.STATUS_ROW_RANGE and blk.locks() == (0, 0)
    assert (lm.report_records(res, d.tag, 0)[0] >> 39) & 1 == 0

    # abort and a missing packet release the lock too
    blk = lm.Block(16)
    blk.weights.ready = [1, 1]
    first = beam_desc(tag=0x60, wset=0)
    second = beam_desc(tag=0x61, wset=1)
    third = beam_desc(tag=0x62, wset=1)
    assert blk.push(first)[0] == 0 and blk.push(second)[0] == 0 and blk.push(third)[0] == 0
    assert blk.locks() == (1, 1)
    assert blk.abort(0x60) is not None and blk.locks() == (0, 1)
    rows = random_port_rows(rng, third, "natural", scale=12)
    blk.beat(*packet_beats(third, rows)[0])
    assert blk.entries[1].result.status == lm.STATUS_MISSING_DATA and blk.locks() == (0, 1)
    blk.gap(100)
    assert blk.locks() == (0, 1)

    # beam-mode timeout counts only some gap cycles
    blk = lm.Block(16)
    blk.weights.ready = [1, 1]
    d = beam_desc(tag=0x70, timeout=100)
    assert blk.push(d)[0] == 0
    blk.beat(*packet_beats(d, rows)[0][:2], 0)
    blk.gap(99)
    try:
        blk.gap(150)
        raise AssertionError("undecided beam-mode gap accepted")
    except ValueError:
        pass
    blk.gap(lm.beam_gap_bounds(100)[1])
    assert blk.entries[0].result.status == lm.STATUS_TIMEOUT

    # port_high has no effect in direct mode
    blk = lm.Block(16)
    d = lm.Descriptor(tag=0x22, streams_log2=1, symbols=1, roots=[25], ncs=13, shifts=2,
                      preambles=2)
    assert blk.push(d)[0] == 0
    for a in range(2):
        for k in range(36):
            tuser = a | (d.tag << 8) | (3 << 20)
            blk.beat(pack_parts(random_parts(rng, 8, 12)), tuser, int(a == 1 and k == 35))
    assert blk.entries[0].result.status == lm.STATUS_OK
    print("beam occasions: weight set through the registers, lock from push to commit, drop, "
          "abort and missing data, row checks on the port index, saturated count at 8191")


def check_beam_stimulus():
    """Arrays, DFT beams and their stated scaling, and both models on one user."""
    from dv.stim import beams as bm
    rng = np.random.default_rng(61)
    for ports, (columns, rows) in bm.ARRAY_SHAPES.items():
        array = bm.planar_array(ports)
        assert (array.columns, array.rows, array.ports) == (columns, rows, ports)
        for count in (16, 4):
            directions = bm.dft_beams(array, count, azimuth=10.0, elevation=5.0)
            a = np.array([array.steering_uv(u, v) for u, v in directions])
            gram = np.abs(a.conj() @ a.T) / ports
            assert np.allclose(gram, np.eye(count), atol=1e-9), (ports, count)
            weights = bm.beam_weights(array, directions)
            w = np.array(weights, dtype=float)
            assert np.abs(w).max() <= 32767
            norm = np.sqrt((w ** 2).sum(axis=(1, 2))) / 32768.0
            assert np.allclose(norm, 1.0, atol=1e-3), norm

    # typical inputs keep the stated exponent rise
    worst = {}
    others = {}
    for ports in (64, 32, 16):
        array = bm.planar_array(ports)
        streams = 16 if ports > 16 else 4
        desc = bm.beam_desc(16, 7, ports=ports, beams=streams, symbols=2, groups=2)
        sig = bm.BeamSignal(array=array, port_gain_db=6.0, noise_rms=2.0 ** 11,
                            users=[bm.BeamUser(0, 3, 4.4, 10.0, azimuth=2.0, elevation=1.0,
                                               spread=2.0)],
                            interferers=[bm.BeamInterferer(20.0, azimuth=3.0, elevation=-2.0)])
        rows = bm.make_port_rows(rng, desc, sig)
        weights = bm.sector_weights(array, streams, 0.0, 0.0)
        ordered = bm.row_order(rng, rows, "weakest")
        powers = [bm.row_power(beats) for _, beats in ordered]
        assert powers == sorted(powers)
        beam_rows, beam_exp = lm.form_beams(desc, weights, ordered)
        rise = 0
        for (b, s), words in beam_rows.items():
            for k, (_, e) in enumerate(words):
                top = max(rows[(p, s)][k][1] for p in range(ports))
                rise = max(rise, e - top)
        assert rise <= bm.BEAM_RISE[ports], (ports, rise)
        worst[ports] = rise

        sig.users[0].snr_db = -12.0
        sig.interferers[0] = bm.BeamInterferer(10.0, azimuth=-25.0, elevation=0.0)
        rows = bm.make_port_rows(rng, desc, sig)
        ordered = bm.row_order(rng, rows, "random")
        result = lm.process_beam_packet(desc, weights, ordered)
        decisions, _ = fm.process_occasion(desc, rows, weights=weights)
        bound, _ = fm.process_occasion(desc, rows, all_ports=True)
        found = [d.preamble for d in result.detections]
        assert 3 in found and decisions[3][0] and bound[3][0], (ports, found)
        others[ports] = (found, sorted(p for p, d in decisions.items() if d[0]),
                         sorted(p for p, d in bound.items() if d[0]))
    print(f"beam stimulus: orthogonal DFT beams of unit norm on 64, 32 and 16 ports, "
          f"exponent rise {worst} within {bm.BEAM_RISE}, user (preamble 3) found by the "
          f"model, the float beams and the float bound over all ports, detections {others}")


def check_beam():
    check_beam_word()
    check_beam_limits()
    check_beam_row()
    check_weight_registers()
    check_push_beam()
    check_beam_float()
    check_beam_block()
    check_beam_stimulus()


# ----------------------------------------------------------------------------
# Factor and whitening accuracy
# ----------------------------------------------------------------------------


def covariance_case(rng, n, kind, cond):
    """Spatial covariance of the named structure with condition number cond."""
    if kind == "spread":
        eig = np.logspace(0, -math.log10(cond), n)
        q, _ = np.linalg.qr(rng.normal(size=(n, n)) + 1j * rng.normal(size=(n, n)))
        return (q * eig) @ q.conj().T
    count = {"rank1": 1, "rank2": 2, "dir8": min(8, n - 1)}[kind]
    steer = rng.normal(size=(n, count)) + 1j * rng.normal(size=(n, count))
    steer /= np.linalg.norm(steer, axis=0)
    powers = np.logspace(0, -1, count) * cond
    return (steer * powers) @ steer.conj().T + np.eye(n)


def accuracy_case(rng, n, kind, cond, vectors=1668, free=0):
    """Factor and whitening errors of one covariance.

    With free set, the covariance is estimated from that many other vectors
    of the same disturbance, as from the preamble-free bins, and the vectors
    whitened are not part of the estimate.
    """
    cov = covariance_case(rng, n, kind, cond)
    root = np.linalg.cholesky(cov)
    count = vectors + free
    white = (rng.normal(size=(n, count)) + 1j * rng.normal(size=(n, count))) / math.sqrt(2)
    samples = root @ white
    scale = 8000.0 / np.max(np.abs(np.concatenate([samples.real, samples.imag])))
    all_re = np.round(samples.real * scale).astype(np.int64)
    all_im = np.round(samples.imag * scale).astype(np.int64)
    y_re, y_im = all_re[:, :vectors], all_im[:, :vectors]
    if free:
        c_re, c_im = all_re[:, vectors:], all_im[:, vectors:]
    else:
        c_re, c_im = y_re, y_im

    acc_re, acc_im = lm.covariance(c_re, c_im)
    _, r_re, r_im = lm.normalize(acc_re, acc_im)
    fac = lm.cholesky(r_re, r_im, 0)
    if fac is None:
        return None
    r_low = np.array(r_re, dtype=float) + 1j * np.array(r_im, dtype=float)
    r_full = np.tril(r_low, -1) + np.tril(r_low, -1).conj().T + np.diag(np.diag(r_low).real)
    r_full /= 32768.0
    cond_loaded = float(np.linalg.cond(r_full))

    chol, x_ref = fm.whiten_reference(r_full, y_re + 1j * y_im)
    l_int = (np.array(fac.w_re, dtype=float) + 1j * np.array(fac.w_im, dtype=float)) / 2.0 ** 24
    l_int += np.diag([fac.dm[k] * 2.0 ** (fac.de[k] - 15) for k in range(n)])
    l_q15 = (np.array(fac.l_re, dtype=float) + 1j * np.array(fac.l_im, dtype=float)) / 2.0 ** 15

    x_re, x_im, _ = lm.whiten(fac, y_re, y_im)
    scale_out = np.array([2.0 ** (g - 8) for g in lm.row_scales(fac)])[:, None]
    x_int = (x_re + 1j * x_im) * scale_out

    def offdiag(m):
        return m[np.tril_indices(n, -1)]

    # invariants: positive pivots, L L^H close to the loaded covariance
    assert all(p > 0 for p in fac.pivots)
    rebuilt = l_int @ l_int.conj().T
    recon = evm_db(rebuilt, r_full)

    return dict(cond=cond_loaded, recon=recon,
                factor=evm_db(l_int, chol),
                handed=evm_db(offdiag(l_q15), offdiag(chol)) if n > 1 else -300.0,
                white=evm_db(x_int, x_ref))


def accuracy_sweep(seed=11, trials=4):
    rng = np.random.default_rng(seed)
    worst = {"factor": -300.0, "handed": -300.0, "white": -300.0, "recon": -300.0}
    print(f"{'streams':>7} {'kind':>6} {'target':>8} {'cond':>10} {'L dB':>8} {'L q15 dB':>9} "
          f"{'white dB':>9} {'LL^H dB':>8}")
    for n in (4, 16):
        for kind in ("spread", "rank1", "rank2", "dir8"):
            for cond in (1e1, 1e2, 1e3, 1e4):
                rows = [accuracy_case(rng, n, kind, cond) for _ in range(trials)]
                rows = [r for r in rows if r is not None]
                if not rows:
                    print(f"{n:7d} {kind:>6} {cond:8.0e} factorization failed")
                    continue
                worst_row = max(rows, key=lambda r: r["white"])
                for key in worst:
                    worst[key] = max(worst[key], max(r[key] for r in rows))
                print(f"{n:7d} {kind:>6} {cond:8.0e} {worst_row['cond']:10.1f} "
                      f"{worst_row['factor']:8.1f} {worst_row['handed']:9.1f} {worst_row['white']:9.1f} "
                      f"{worst_row['recon']:8.1f}")
    print(f"worst EVM: factor {worst['factor']:.1f} dB, handed-over L {worst['handed']:.1f} dB, "
          f"whitened output {worst['white']:.1f} dB (limit {EVM_LIMIT_DB} dB), "
          f"L L^H against the loaded covariance {worst['recon']:.1f} dB")
    return worst


# free vector counts: B4 of LRA 139 and two symbols of LRA 839 at 16 streams,
# and the smallest occasions FREE_COUNT admits at 4 streams
FREE_COUNTS = ((16, 60, "139 x12"), (16, 50, "839 x2"), (4, 10, "139 x2"), (4, 25, "839 x1"))
FREE_COND_LIMIT = 1e4


def free_sweep(seed=12, trials=4):
    """Whitening with covariances from the few vectors of the preamble-free bins.

    Only rows whose loaded condition number is 10^4 or less are judged. An
    attempt without loading can fail on the few vectors, and only above that
    condition number, because the pivot limit lies below the smallest pivot at
    10^4.
    """
    rng = np.random.default_rng(seed)
    worst = {"factor": -300.0, "handed": -300.0, "white": -300.0, "recon": -300.0}
    above = 0
    failed = 0
    print(f"{'streams':>7} {'vectors':>8} {'kind':>6} {'target':>8} {'cond':>10} {'L dB':>8} "
          f"{'L q15 dB':>9} {'white dB':>9} {'LL^H dB':>8}")
    for n, free, label in FREE_COUNTS:
        for kind in ("spread", "rank1", "rank2", "dir8"):
            for cond in (1e1, 1e2, 1e3, 1e4):
                for _ in range(trials):
                    row = accuracy_case(rng, n, kind, cond, free=free)
                    if row is None:
                        failed += 1
                        print(f"{n:7d} {label:>8} {kind:>6} {cond:8.0e} factorization failed, "
                              f"not judged")
                        continue
                    judged = row["cond"] <= FREE_COND_LIMIT
                    if judged:
                        for key in worst:
                            worst[key] = max(worst[key], row[key])
                    else:
                        above += 1
                    print(f"{n:7d} {label:>8} {kind:>6} {cond:8.0e} {row['cond']:10.1f} "
                          f"{row['factor']:8.1f} {row['handed']:9.1f} {row['white']:9.1f} "
                          f"{row['recon']:8.1f}{'' if judged else '  above 10^4, not judged'}")
    print(f"free-bin covariances, worst EVM up to a condition number of 10^4: factor "
          f"{worst['factor']:.1f} dB, handed-over L {worst['handed']:.1f} dB, whitened output "
          f"{worst['white']:.1f} dB (limit {EVM_LIMIT_DB} dB), L L^H {worst['recon']:.1f} dB, "
          f"{above} cases above 10^4 and {failed} failed attempts without loading not judged")
    return worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=4)
    args = parser.parse_args()
    check_zc()
    check_twiddle()
    check_ifft()
    check_rsqrt()
    check_identity()
    check_push_tag()
    check_header_flags()
    check_push_free_count()
    check_header_noise()
    check_free_covariance()
    check_noise_figure()
    check_ring_registers()
    check_restricted()
    check_beam()
    test_contexts.run()
    worst = accuracy_sweep(trials=args.trials)
    free = free_sweep(trials=args.trials)
    ok = all(w["white"] < EVM_LIMIT_DB and w["factor"] < EVM_LIMIT_DB
             and w["recon"] < EVM_LIMIT_DB for w in (worst, free))
    print("PASS model" if ok else "FAIL model")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
