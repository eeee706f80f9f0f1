#!/usr/bin/env python3
# ============================================================================
# cov_cases.py : covariance accumulator stimulus and expected values
# ============================================================================
"""Fills the banks of every listed case and computes its normalized covariance."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "chol"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import chol_model as cm  # noqa: E402
import lnt_model as lm  # noqa: E402

ROW_BEATS = {139: 36, 839: 216}
BANK_DEPTH = 432
SOURCES = {"seq": 0, "free": 1}
RB_BEATS = 3
TUSER_EXP_MAX = 15


def sat15(value):
    return min(max(value, -16384), 16383)


def store_beat(parts, tuser_exp):
    """Storage rule of the preamble-free source: every mantissa decides the fit."""
    if all(-16384 <= v <= 16383 for v in parts):
        return list(parts), tuser_exp
    return [sat15(cm.rnd(v, 1)) for v in parts], tuser_exp + 1


def free_rows(rng, name, n, lra, kbar, symbols):
    """Raw rows of one occasion stored as the ingress does for the preamble-free source.

    Returns words[(symbol, stream)] = [(mantissas, exponent)] and the stream exponents.
    """
    row_beats = ROW_BEATS[lra]
    row_sc = row_beats * 4
    blocks = row_beats // RB_BEATS
    guard = np.array([k < kbar or k >= kbar + lra for k in range(row_sc)])
    guard_only = [b for b in range(blocks) if guard[b * 12:(b + 1) * 12].all()]
    mixing = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))

    # TUSER exponent of every resource block, per stream and symbol
    base = [int(e) for e in rng.integers(2, 12, size=n)]
    tuser = {}
    for s in range(symbols):
        for a in range(n):
            offsets = [0 if rng.random() < 0.6 else int(rng.integers(1, 7)) for _ in range(blocks)]
            tuser[(s, a)] = [max(0, base[a] - o) for o in offsets]
            if "gonly" in name and guard_only:
                # one guard-only block one exponent above every other block
                tuser[(s, a)][guard_only[(s + a) % len(guard_only)]] = base[a] + 1
    if "wide" in name and n > 1:
        # a hot guard block far above the rest of stream 1
        for s in range(symbols):
            tuser[(s, 1)] = [min(e, 1) for e in tuser[(s, 1)]]
        hot = guard_only[0] if guard_only else (0 if kbar else blocks - 1)
        tuser[(0, 1)][hot] = TUSER_EXP_MAX

    words = {}
    raw = {}
    for s in range(symbols):
        source = rng.standard_normal((row_sc, n)) + 1j * rng.standard_normal((row_sc, n))
        mixed = source @ mixing.T
        for a in range(n):
            amplitude = rng.choice([0.2, 0.5] if "small" in name else [300.0, 2000.0, 6000.0])
            scale = np.full(row_sc, amplitude)
            if "hot" in name:
                # guard parts above 16383 force the fit shift of their beat
                scale[guard] = rng.choice([9000.0, 20000.0])
            # a guard-only block test keeps every other word at its TUSER exponent
            low, high = (-16384, 16383) if "gonly" in name else (-32768, 32767)
            re = np.clip(np.round(mixed[:, a].real * scale), low, high).astype(int)
            im = np.clip(np.round(mixed[:, a].imag * scale), low, high).astype(int)
            if "hot" in name:
                edge = int(rng.choice(np.flatnonzero(guard)))
                re[edge], im[edge] = -32768, 32767
            row = []
            raw[(a, s)] = []
            for t in range(row_beats):
                parts = [int(v) for j in range(4) for v in (re[4 * t + j], im[4 * t + j])]
                row.append(store_beat(parts, tuser[(s, a)][t // RB_BEATS]))
                data = sum((v & 0xFFFF) << (16 * j) for j, v in enumerate(parts))
                raw[(a, s)].append((data, tuser[(s, a)][t // RB_BEATS]))
            words[(s, a)] = row
    stream_exp = [max(e for s in range(symbols) for _, e in words[(s, a)]) for a in range(n)]
    return words, stream_exp + [0] * (16 - n), guard, raw


def model_check(name, n, lra, kbar, symbols, raw, stream_exp, acc, exponent):
    """Compare the stream exponents and sums with the bit-accurate model of the block."""
    desc = lm.Descriptor(lra=int(lra == 839), kbar=kbar, streams_log2=n.bit_length() - 1,
                         symbols=symbols, ncoh=1, groups=symbols, cov_src=lm.COV_FREE)
    debug = lm.process_packet(desc, raw).debug
    model_acc = {(i, j): (debug["acc_re"][i][j], debug["acc_im"][i][j])
                 for i in range(n) for j in range(i + 1)}
    model_exp = [int(e) for e in debug["stream_exp"]]
    model_s = lm.normalize(debug["acc_re"], debug["acc_im"])[0]
    if model_exp != stream_exp[:n] or model_acc != acc or model_s != exponent:
        raise SystemExit(f"{name}: expected covariance differs from dv/model/lnt_model.py")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--streams", type=int, default=16)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    banks = args.streams

    lines = []
    count = 0
    for text in pathlib.Path(args.cases).read_text().splitlines():
        fields = text.split()
        if not fields or fields[0].startswith("#"):
            continue
        name, log2n, lra, kbar, symbols, load, ready, flush, seed = fields[:9]
        cov_src = SOURCES[fields[9] if len(fields) > 9 else "seq"]
        log2n, lra, kbar, symbols = int(log2n), int(lra), int(kbar), int(symbols)
        n = 1 << log2n
        row_beats = ROW_BEATS[lra]
        if n > banks or -(-symbols * n // banks) * row_beats > BANK_DEPTH:
            continue
        rng = np.random.default_rng(int(seed))
        if cov_src:
            lines.extend(free_case(rng, name, count, n, lra, kbar, symbols, banks, fields[5:8]))
            count += 1
            continue

        # stream exponents, some far apart so that whole streams align to zero
        stream_exp = [int(e) for e in rng.integers(0, 24, size=16)]
        if n > 1:
            stream_exp[1] = min(31, stream_exp[0] + 17)
        mixing = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))
        words = []
        aligned = [[None] * n for _ in range(symbols)]
        for s in range(symbols):
            source = rng.standard_normal((row_beats * 4, n)) + 1j * rng.standard_normal((row_beats * 4, n))
            mixed = source @ mixing.T
            for a in range(n):
                amplitude = rng.choice([0.2, 0.5] if "small" in name else [300.0, 2000.0, 6000.0])
                re = np.clip(np.round(mixed[:, a].real * amplitude), -16384, 16383).astype(int)
                im = np.clip(np.round(mixed[:, a].imag * amplitude), -16384, 16383).astype(int)
                row = s * n + a
                bank = row % banks
                base = (row // banks) * row_beats
                values = []
                for t in range(row_beats):
                    # one exponent per resource block of three beats
                    block = t // 3
                    offset = 0 if (block == 0 or rng.random() < 0.6) else int(rng.integers(1, 20))
                    if block != 0 and t % 3 != 0:
                        offset = words[-1][2]
                    exponent = max(0, stream_exp[a] - offset)
                    samples = [(int(re[4 * t + j]), int(im[4 * t + j])) for j in range(4)]
                    words.append((bank, base + t, stream_exp[a] - exponent, exponent, samples))
                    shift = stream_exp[a] - exponent
                    values.extend((cm.rnd(i, shift), cm.rnd(q, shift)) for i, q in samples)
                aligned[s][a] = values[kbar:kbar + lra]
        vectors = [[aligned[s][a][k] for a in range(n)] for s in range(symbols) for k in range(lra)]
        acc = cm.accumulate_fast(vectors, n)
        rdd, exponent = cm.normalize(acc, n, int(load))
        order = [(i, j) for j in range(n) for i in range(j, n)]

        lines.append(f"{count} {log2n} {int(lra == 839)} {kbar} {symbols} {load} {ready} {flush} 0")
        lines.append(" ".join(str(e) for e in stream_exp))
        lines.append(str(len(words)))
        for bank, addr, _offset, exp, samples in words:
            flat = " ".join(f"{i} {q}" for i, q in samples)
            lines.append(f"{bank} {addr} {exp} {flat}")
        lines.append(f"{exponent} {len(order)}")
        for i, j in order:
            lines.append(f"{i} {j} {rdd[(i, j)][0]} {rdd[(i, j)][1]}")
        count += 1
        print(f"case {count - 1} {name}: n={n} lra={lra} kbar={kbar} symbols={symbols} s={exponent}")
    (out / "cases.txt").write_text(f"{count}\n" + "\n".join(lines) + "\n")


def free_case(rng, name, count, n, lra, kbar, symbols, banks, controls):
    """Case lines of one preamble-free occasion, with its expected covariance."""
    load, ready, flush = controls
    row_beats = ROW_BEATS[lra]
    words, stream_exp, guard, raw = free_rows(rng, name, n, lra, kbar, symbols)
    free = np.flatnonzero(guard)

    # aligned values of every free subcarrier, one vector per symbol and subcarrier
    vectors = []
    for s in range(symbols):
        aligned = []
        for a in range(n):
            row = words[(s, a)]
            aligned.append([(cm.rnd(row[k // 4][0][2 * (k % 4)], stream_exp[a] - row[k // 4][1]),
                             cm.rnd(row[k // 4][0][2 * (k % 4) + 1], stream_exp[a] - row[k // 4][1]))
                            for k in free])
        vectors.extend([aligned[a][f] for a in range(n)] for f in range(len(free)))
    acc = cm.accumulate_fast(vectors, n)
    rdd, exponent = cm.normalize(acc, n, int(load))
    model_check(name, n, lra, kbar, symbols, raw, stream_exp, acc, exponent)
    order = [(i, j) for j in range(n) for i in range(j, n)]

    lines = [f"{count} {n.bit_length() - 1} {int(lra == 839)} {kbar} {symbols} {load} {ready} {flush} 1",
             " ".join(str(e) for e in stream_exp),
             str(symbols * n * row_beats)]
    for s in range(symbols):
        for a in range(n):
            row_index = s * n + a
            bank = row_index % banks
            base = (row_index // banks) * row_beats
            for t, (parts, exp) in enumerate(words[(s, a)]):
                lines.append(f"{bank} {base + t} {exp} " + " ".join(str(v) for v in parts))
    lines.append(f"{exponent} {len(order)}")
    lines.extend(f"{i} {j} {rdd[(i, j)][0]} {rdd[(i, j)][1]}" for i, j in order)
    print(f"case {count} {name}: n={n} lra={lra} kbar={kbar} symbols={symbols} free "
          f"vectors={len(vectors)} s={exponent} stream_exp={stream_exp[:n]}")
    return lines


if __name__ == "__main__":
    main()
