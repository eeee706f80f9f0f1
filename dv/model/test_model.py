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
    check_ring_registers()
    worst = accuracy_sweep(trials=args.trials)
    ok = worst["white"] < EVM_LIMIT_DB and worst["factor"] < EVM_LIMIT_DB \
        and worst["recon"] < EVM_LIMIT_DB
    print("PASS model" if ok else "FAIL model")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
