#!/usr/bin/env python3
# ============================================================================
# run_beam.py : beam datapath unit test against the bit-accurate model
# ============================================================================
"""Writes the commands of one case, runs tb_lnt_beam and checks its output."""

import argparse
import copy
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(HERE.parent))

from dv.model import lnt_model as lm  # noqa: E402
import shared_build  # noqa: E402

RTL = ROOT / "rtl"
SOURCES = ["lnt_prach_pkg.sv", "lnt_ram_sp.sv", "lnt_ram_1r1w.sv", "lnt_clk_gate.sv",
           "lnt_fifo.sv", "lnt_beam_weights.sv", "lnt_beam_lane.sv", "lnt_beam.sv"]
BUBBLE_PER_ROW = 6
ACCEPT_SLACK = 50

# ----------------------------------------------------------------------------
# Command writer with the weight model
# ----------------------------------------------------------------------------


class Vectors:
    def __init__(self, num_streams, num_contexts, seed):
        self.n = num_streams
        self.contexts = num_contexts
        self.rng = np.random.default_rng(seed)
        self.lines = []
        # one register model per context, every access goes to self.ctx
        self.context_regs = [lm.WeightRegisters(num_streams) for _ in range(num_contexts)]
        self.ctx = 0
        # expectations in output order: ("read", value), ("background", snapshot),
        # ("occasion", expected)
        self.expect = []

    @property
    def regs(self):
        return self.context_regs[self.ctx]

    def weight(self, addr_we=0, data_we=0, data_re=0, ready_set=0, wdata=0, strb=0xF):
        regs = self.regs
        if addr_we:
            regs.write_waddr(wdata, strb)
        if data_we:
            regs.write_wdata(wdata, strb)
        if data_re:
            self.expect.append(("read", regs.read_wdata()))
        if ready_set:
            regs.write_wcmd(ready_set)
        self.lines.append(f"W {self.ctx} {addr_we} {data_we} {data_re} {ready_set} "
                          f"{wdata & 0xFFFFFFFF:08x} {strb:x}")

    def waddr(self, value, strb=0xF):
        self.weight(addr_we=1, wdata=value, strb=strb)

    def wdata(self, value, strb=0xF):
        self.weight(data_we=1, wdata=value, strb=strb)

    def read(self):
        self.weight(data_re=1)

    def check(self, every=False):
        if every:
            current = self.ctx
            for ctx in range(self.contexts):
                self.ctx = ctx
                self.check()
            self.ctx = current
            return
        regs = self.regs
        flags = 0
        for wset in range(lm.WEIGHT_SETS):
            for port in range(lm.MAX_PORTS):
                if regs.written[wset][port]:
                    flags |= 1 << (64 * wset + port)
        ready = regs.ready[0] | (regs.ready[1] << 1)
        self.lines.append(f"CHK {self.ctx} {regs.waddr:03x} {ready:x} {flags:032x}")

    def reset(self, cycles=5):
        self.lines.append(f"RST {cycles}")
        for regs in self.context_regs:
            regs.reset()

    def write_set(self, wset, weights, ports=range(lm.MAX_PORTS), ready=True):
        for port in ports:
            self.waddr((wset << 10) | (port << 4))
            for beam in range(self.n):
                self.wdata(lm.weight_word(weights[beam][port]))
        if ready:
            self.weight(ready_set=1 << wset)

    def background(self, on, gap=5):
        if on:
            self.expect.append(("background", copy.deepcopy(self.regs)))
        self.lines.append(f"BG {int(on)} {gap} {self.ctx}")

    def side_writes(self, ctx, accesses):
        """Queue WADDR and WDATA writes of context ctx that run beside the next beats."""
        regs = self.context_regs[ctx]
        for addr_we, value, gap in accesses:
            if addr_we:
                regs.write_waddr(value)
            else:
                regs.write_wdata(value)
            self.lines.append(f"SQ {ctx} {int(addr_we)} {int(not addr_we)} "
                              f"{value & 0xFFFFFFFF:08x} {gap}")

    def occasion(self, desc, port_rows, gaps=0, background=False, side=None):
        """One beam packet: port_rows [((port, symbol), [(data, exponent), ...]), ...]."""
        self.lines.append(f"OCC 0 {desc.streams_log2} {desc.lra} {self.ctx} {desc.wset}")
        if side:
            self.side_writes(*side)
            self.lines.append("BGS")
        started = set()
        for (port, symbol), beats in port_rows:
            first = symbol not in started
            started.add(symbol)
            for j, (data, e) in enumerate(beats):
                fit = lm.fit_lanes(desc, j)
                mask = sum(1 << k for k in range(4) if fit[k])
                track = 1 if desc.cov_src == lm.COV_FREE else int(any(lm.sequence_lanes(desc, j)))
                gap = int(self.rng.integers(0, gaps + 1)) if gaps else 0
                self.lines.append(f"B {gap} {int(j == 0)} {int(first)} {port} {symbol} {j} {e} "
                                  f"{mask:x} {track} {data:032x}")
        weights = self.regs.matrix(desc.wset)
        rows, stream_exp = lm.form_beams(desc, weights, port_rows)
        count = desc.symbols * desc.streams
        if background:
            self.background(False)
        if side:
            self.lines.append("BGSWAIT")
        self.lines.append(f"DUMP {count} {desc.row_beats} {desc.streams}")
        beats = sum(len(b) for _, b in port_rows)
        self.expect.append(("occasion", dict(desc=desc, rows=rows, exp=stream_exp, beats=beats,
                                             port_rows=len(port_rows), gaps=gaps)))

    def write(self, path):
        path.write_text("\n".join(self.lines + ["END"]) + "\n")


# ----------------------------------------------------------------------------
# Output check
# ----------------------------------------------------------------------------


def decode_word(text):
    word = int(text, 16)
    parts = []
    for j in range(4):
        sample = (word >> (30 * j)) & ((1 << 30) - 1)
        for shift in (0, 15):
            v = (sample >> shift) & 0x7FFF
            parts.append(v - 0x8000 if v & 0x4000 else v)
    return parts, (word >> 120) & 0x1F


def check_output(vectors, path, figures):
    lines = [line.split() for line in path.read_text().splitlines() if line.strip()]
    index = 0
    errors = 0
    reads = 0
    for kind, value in vectors.expect:
        if kind == "read":
            op, got = lines[index]
            index += 1
            assert op == "R", lines[index - 1]
            reads += 1
            if int(got, 16) != value:
                print(f"read {reads}: {got}, expected {value:08x}")
                errors += 1
        elif kind == "background":
            regs = value
            while index < len(lines) and lines[index][0] == "R":
                got = int(lines[index][1], 16)
                want = regs.read_wdata()
                index += 1
                reads += 1
                if got != want:
                    print(f"background read {reads}: {got:08x}, expected {want:08x}")
                    errors += 1
        else:
            desc = value["desc"]
            op, beats, rows, cycles, drain = lines[index]
            index += 1
            beats, rows, cycles, drain = int(beats), int(rows), int(cycles), int(drain)
            bound = 2 * value["beats"] + BUBBLE_PER_ROW * value["port_rows"] + ACCEPT_SLACK
            figures.append((value["beats"], value["port_rows"], cycles, drain, bound))
            if beats != value["beats"] or rows != value["port_rows"]:
                print(f"occasion: {beats} beats in {rows} rows, expected {value['beats']} in "
                      f"{value['port_rows']}")
                errors += 1
            if value["gaps"] == 0 and cycles > bound:
                print(f"occasion: {cycles} cycles for {beats} beats, above {bound}")
                errors += 1
            words = 0
            while index < len(lines) and lines[index][0] == "M":
                _, r, j, text = lines[index]
                index += 1
                r, j = int(r), int(j)
                symbol, beam = divmod(r, desc.streams)
                want_parts, want_exp = value["rows"][(beam, symbol)][j]
                parts, exponent = decode_word(text)
                if parts != list(want_parts) or exponent != want_exp:
                    if errors < 20:
                        print(f"beam {beam} symbol {symbol} word {j}: {parts} exp {exponent}, "
                              f"expected {list(want_parts)} exp {want_exp}")
                    errors += 1
                words += 1
            if words != desc.symbols * desc.streams * desc.row_beats:
                print(f"occasion: {words} words dumped")
                errors += 1
            while index < len(lines) and lines[index][0] == "X":
                _, beam, exponent = lines[index]
                index += 1
                if int(exponent) != value["exp"][int(beam)]:
                    print(f"beam_exp_o[{beam}] {exponent}, expected {value['exp'][int(beam)]}")
                    errors += 1
    if index < len(lines) and lines[index][0] == "R":
        print("more weight reads than expected")
        errors += 1
    return errors, reads


# ----------------------------------------------------------------------------
# Stimulus helpers
# ----------------------------------------------------------------------------


def pack(parts):
    data = 0
    for k, v in enumerate(parts):
        data |= (int(v) & 0xFFFF) << (16 * k)
    return data


def random_parts(rng, scale_bits):
    scale = 2.0 ** scale_bits
    return np.clip(np.round(rng.normal(0.0, scale, 8)), -32768, 32767).astype(int)


def special_weights(rng, n):
    """Full-scale, zero, half-scale and random weights per beam, every port."""
    # A half-scale weight puts every product with an odd x_r + x_i on an exact half
    patterns = [(-32768, -32768), (0, 0), (32767, 32767), (-32768, 32767), (32767, -32768),
                (16384, -16384)]
    weights = []
    for beam in range(n):
        kind = beam % 8
        if kind < len(patterns):
            weights.append([patterns[kind]] * lm.MAX_PORTS)
        else:
            weights.append([(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                            for _ in range(lm.MAX_PORTS)])
    return weights


def random_weights(rng, n, scale=0.125):
    out = []
    for _ in range(n):
        row = []
        for _ in range(lm.MAX_PORTS):
            w = scale * (rng.normal() + 1j * rng.normal())
            row.append((int(np.clip(round(32768 * w.real), -32768, 32767)),
                        int(np.clip(round(32768 * w.imag), -32768, 32767))))
        out.append(row)
    return out


def step_coverage(desc, weights, port_rows):
    """Exponent differences, rises and saturations met by the accumulate step of every word."""
    beams = desc.streams
    stored = {}
    differences = set()
    rises = 0
    saturations = 0
    top = 0
    for (port, symbol), beats in port_rows:
        for j, (data, e) in enumerate(beats):
            samples = lm.beat_samples(data)
            fit = lm.fit_lanes(desc, j)
            for b in range(beams):
                key = (b, symbol, j)
                first = key not in stored
                old, old_exp = stored.get(key, ([0] * 8, 0))
                if not first:
                    differences.add(old_exp - e)
                parts, exponent = lm.beam_accumulate_word(old, old_exp, first, samples, e,
                                                          weights[b][port], fit)
                base = max(old_exp, e) if not first else e
                rises += exponent > base
                saturations += any(abs(p) >= 16383 and p in (-16384, 16383) for p in parts)
                top = max(top, exponent)
                stored[key] = (parts, exponent)
    return differences, rises, saturations, top, stored


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------


def case_step(v):
    """Accumulate step at every reachable exponent difference, saturation and rise."""
    n = v.n
    rng = v.rng
    weights = special_weights(rng, n)
    v.write_set(0, weights)
    v.check()
    full = pack([-32768] * 8)

    # one symbol of 64 rows: climbing beats, then beats that meet the climbed words
    desc = lm.Descriptor(lra=0, kbar=3, streams_log2=n.bit_length() - 1, symbols=1,
                         ports_log2=6, wset=0)
    port_rows = []
    for port in range(64):
        beats = []
        for j in range(desc.row_beats):
            if j < 6 or (j < 12 and port < 48):
                beats.append((full, 15))
            elif j < 12:
                beats.append((pack(random_parts(rng, 14)), (port - 48 + j) % 16))
            elif j < 28 and port < 2:
                # a word at exponent 0 met by a row at every exponent
                e = 0 if port == 0 else j - 12
                beats.append((pack(random_parts(rng, 3 if port == 0 else 14)), e))
            else:
                kind = rng.integers(0, 4)
                if kind == 0:
                    parts = rng.choice([-32768, 32767], 8)
                else:
                    parts = random_parts(rng, int(rng.integers(0, 15)))
                beats.append((pack(parts), int(rng.integers(0, 16))))
        port_rows.append(((port, 0), beats))
    differences, rises, saturations, top, _ = step_coverage(desc, weights, port_rows)
    reachable = set(range(-15, lm.BEAM_EXP_MAX))
    missing = sorted(reachable - differences)
    print(f"step: exponent differences {min(differences)} to {max(differences)} "
          f"({len(differences)} values), rises {rises}, saturated words {saturations}, "
          f"highest word exponent {top}")
    print("step: differences below -15 cannot occur, a stored word exponent is at least 0 "
          "and a TUSER exponent at most 15, and 24 cannot occur, a word reaches exponent 24 "
          "only with the last of 64 rows of its symbol")
    assert not missing, f"differences not reached: {missing}"
    assert top == lm.BEAM_EXP_MAX and rises and saturations
    v.occasion(desc, port_rows)

    # preamble-free source, two symbols in random order
    desc = lm.Descriptor(lra=0, kbar=0, streams_log2=n.bit_length() - 1, symbols=2,
                         ports_log2=6, wset=0, cov_src=lm.COV_FREE)
    keys = [(p, s) for s in range(2) for p in range(64)]
    order = [keys[i] for i in rng.permutation(len(keys))]
    port_rows = []
    for port, symbol in order:
        beats = []
        for j in range(desc.row_beats):
            e = int(rng.integers(0, 16))
            parts = random_parts(rng, int(rng.integers(0, 16)))
            beats.append((pack(parts), e))
        port_rows.append(((port, symbol), beats))
    v.occasion(desc, port_rows)


def spread_rows(rng, ports, symbols, row_beats):
    """Random port rows whose exponents spread over 0 to 15 by port."""
    levels = rng.permutation(np.arange(ports) % 16)
    rows = {}
    for port in range(ports):
        for symbol in range(symbols):
            beats = []
            for j in range(row_beats):
                if j % 3 == 0:
                    e = int(min(15, levels[port] + rng.integers(0, 3)))
                parts = random_parts(rng, int(rng.integers(6, 15)))
                beats.append((pack(parts), e))
            rows[(port, symbol)] = beats
    keys = list(rows)
    return [(keys[i], rows[keys[i]]) for i in rng.permutation(len(keys))]


def case_order(v):
    """Rows in random order, per-port exponents over 0 to 15, weight reads in between."""
    n = v.n
    rng = v.rng
    weights = random_weights(rng, n)
    # ports 40 to 47 of set 1 are never written and form beams as zero
    v.write_set(1, weights, ports=[p for p in range(64) if not 40 <= p < 48])
    v.write_set(0, random_weights(rng, n, 0.25))
    v.check()

    # the last context holds other weights under the same set numbers
    last = v.contexts - 1
    if last:
        v.ctx = last
        v.write_set(1, random_weights(rng, n, 0.5), ports=range(16))
        v.write_set(0, random_weights(rng, n))
        v.ctx = 0
    v.check(every=True)
    shapes = [dict(lra=0, kbar=2, beams=n, symbols=4, ports=48, cov_src=0, wset=1, gaps=2),
              dict(lra=0, kbar=5, beams=max(1, n // 4), symbols=3, ports=16, cov_src=1, wset=0,
                   gaps=0),
              dict(lra=1, kbar=12, beams=n, symbols=2, ports=16, cov_src=0, wset=1, gaps=0)]
    if last:
        shapes += [dict(lra=0, kbar=4, beams=n, symbols=2, ports=16, cov_src=0, wset=1, gaps=1,
                        ctx=last),
                   dict(lra=0, kbar=1, beams=n, symbols=1, ports=32, cov_src=1, wset=0, gaps=0,
                        ctx=last)]
    for shape in shapes:
        v.ctx = shape.get("ctx", 0)
        desc = lm.Descriptor(lra=shape["lra"], kbar=shape["kbar"],
                             streams_log2=shape["beams"].bit_length() - 1,
                             symbols=shape["symbols"], ports_log2=6, wset=shape["wset"],
                             cov_src=shape["cov_src"])
        port_rows = spread_rows(rng, shape["ports"], desc.symbols, desc.row_beats)
        v.waddr(shape["wset"] << 10 | (int(rng.integers(0, 64)) << 4))
        v.background(True, gap=4)
        v.occasion(desc, port_rows, gaps=shape["gaps"], background=True)
        v.waddr(0)
        v.check(every=True)
    v.ctx = 0

    # Another context stores ports while every row of this occasion loads its
    # own weights. A lone write of the last beam stores the port, so each
    # WADDR and WDATA pair is one store, and the stores then read back. The
    # random idle cycles keep the stores from running in step with the rows.
    if last:
        desc = lm.Descriptor(lra=0, kbar=3, streams_log2=n.bit_length() - 1, symbols=2,
                             ports_log2=6, wset=1)
        port_rows = spread_rows(rng, 16, desc.symbols, desc.row_beats)
        beats = sum(len(b) for _, b in port_rows)
        stores = []
        for index in range(beats // 3):
            wset, port = (index // 64) % 2, index % 64
            stores.append((True, (wset << 10) | (port << 4) | (n - 1), int(rng.integers(0, 4))))
            stores.append((False, int(rng.integers(0, 1 << 32)), 0))
        v.occasion(desc, port_rows, side=(last, stores))
        v.check(every=True)
        v.ctx = last
        v.waddr(0)
        for _ in range(lm.WEIGHT_SETS * lm.MAX_PORTS * n):
            v.read()
        v.check()
        v.ctx = 0


def case_weights(v):
    """Weight window: address, staging, store, written flags, ready bits and reset."""
    n = v.n
    rng = v.rng
    v.check(every=True)

    # a read and a write in the first cycle after reset
    v.reset()
    v.read()
    v.check()
    v.reset()
    v.wdata(0x12348765)
    for beam in range(1, n):
        v.wdata(0x00010000 * beam + beam)
    v.check()
    v.waddr(0)
    for _ in range(n + 1):
        v.read()
    v.check()

    # staging cleared by the store: only the last beam written on port 5
    v.waddr((5 << 4) | (n - 1))
    v.wdata(0x7FFF8000)
    v.waddr(5 << 4)
    for _ in range(n):
        v.read()
    v.check()

    # staging cleared by reset: beams before the reset read zero
    v.waddr(0x400 | (9 << 4))
    for beam in range(n // 2):
        v.wdata(0x11110000 + beam)
    v.reset()
    v.waddr(0x400 | (9 << 4) | (n // 2))
    for beam in range(n // 2, n):
        v.wdata(0x22220000 + beam)
    v.check()
    v.waddr(0x400 | (9 << 4))
    for _ in range(n):
        v.read()

    # wrap from the last beam of port 63 of set 1, reserved beam bits
    v.waddr(0x7FF)
    v.check()
    v.waddr(0x400 | (63 << 4) | (n - 1))
    v.wdata(0xCAFEF00D)
    v.check()
    v.read()
    v.check()

    # random accesses with strobes, spread over the contexts
    v.check(every=True)
    for step in range(700):
        if step % 5 == 0:
            v.ctx = int(rng.integers(0, v.contexts))
        kind = rng.choice(["addr", "data", "read", "ready", "data"])
        strb = int(rng.integers(0, 16)) if rng.random() < 0.3 else 0xF
        if kind == "addr":
            if rng.random() < 0.3:
                value = 0x400 | (63 << 4) | int(rng.integers(n - 2, n))
            else:
                value = int(rng.integers(0, 1 << 32))
            v.waddr(value, strb)
        elif kind == "data":
            v.wdata(int(rng.integers(0, 1 << 32)), strb)
        elif kind == "read":
            v.read()
        else:
            v.weight(ready_set=int(rng.integers(1, 4)))
        if step % 7 == 0:
            v.check()
        if step == 400:
            v.reset()
            v.check(every=True)
            for _ in range(3):
                v.read()
    v.check(every=True)
    for ctx in range(v.contexts):
        v.ctx = ctx
        v.waddr(0)
        for _ in range(lm.WEIGHT_SETS * lm.MAX_PORTS * n):
            v.read()
    v.check(every=True)
    v.ctx = 0


CASES = {"step": case_step, "order": case_order, "weights": case_weights}


# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--streams", type=int, default=16)
    parser.add_argument("--contexts", type=int, default=4)
    parser.add_argument("--build", default=str(ROOT / "build" / "beam"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default="")
    args = parser.parse_args()
    work = pathlib.Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)

    vectors = Vectors(args.streams, args.contexts, args.seed * 1000 + args.streams)
    CASES[args.case](vectors)
    vectors.write(work / "vectors.txt")

    command = (["verilator"] + shared_build.verilator_flags()
               + ["-O2", "--timescale", "1ns/1ps", f"-GNumStreams={args.streams}",
                  f"-GNumContexts={args.contexts}",
                  "-I" + str(RTL), "--top-module", "tb_lnt_beam", "-o", "sim"]
               + [str(RTL / s) for s in SOURCES] + [str(HERE / "tb_lnt_beam.sv")])
    with open(work / "build.log", "w") as log:
        folder, result = shared_build.verilate(command, work / "obj", cwd=ROOT, stdout=log,
                                               stderr=log)
    if result.returncode != 0:
        print((work / "build.log").read_text()[-3000:])
        print("FAIL build")
        return 1
    out = work / "out.txt"
    run = [str(pathlib.Path(folder) / "sim"), f"+vectors={work / 'vectors.txt'}",
           f"+out={out}"] + shared_build.run_flags(args.seed)
    with open(work / "sim.log", "w") as log:
        status = __import__("subprocess").run(run, cwd=ROOT, stdout=log, stderr=log).returncode
    text = (work / "sim.log").read_text()
    print("\n".join(line for line in text.splitlines() if "occasion:" in line
                    or "%Error" in line or "%Fatal" in line or "Assertion" in line)[-4000:])
    if status != 0 or "PASS tb_lnt_beam" not in text:
        print(text[-2000:])
        print("FAIL simulation")
        return 1
    figures = []
    errors, reads = check_output(vectors, out, figures)
    for beats, rows, cycles, drain, bound in figures:
        print(f"occasion of {beats} beats in {rows} rows: accepted in {cycles} cycles "
              f"(bound {bound} without gaps), drain {drain} cycles")
    print(f"weight reads checked {reads}")
    if errors:
        print(f"FAIL {errors} differences from the model")
        return 1
    if args.name:
        print(f"PASS {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
