# ============================================================================
# test_model.py : self-checks and factor accuracy of the model
# ============================================================================

import argparse
import math
import os
import sys

import numpy as np

from . import float_model as fm
from . import lnt_model as lm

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
    print("report header: flag bit 4 reads zero")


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
    assert lm.REJECT_NAMES[12] == "FREE_COUNT" and len(lm.REJECT_NAMES) == 13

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


def accuracy_case(rng, n, kind, cond, vectors=1668):
    cov = covariance_case(rng, n, kind, cond)
    root = np.linalg.cholesky(cov)
    white = (rng.normal(size=(n, vectors)) + 1j * rng.normal(size=(n, vectors))) / math.sqrt(2)
    samples = root @ white
    scale = 8000.0 / np.max(np.abs(np.concatenate([samples.real, samples.imag])))
    y_re = np.round(samples.real * scale).astype(np.int64)
    y_im = np.round(samples.imag * scale).astype(np.int64)

    acc_re, acc_im = lm.covariance(y_re, y_im)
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
    worst = accuracy_sweep(trials=args.trials)
    ok = worst["white"] < EVM_LIMIT_DB and worst["factor"] < EVM_LIMIT_DB \
        and worst["recon"] < EVM_LIMIT_DB
    print("PASS model" if ok else "FAIL model")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
