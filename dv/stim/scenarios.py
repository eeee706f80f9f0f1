# ============================================================================
# scenarios.py : top-level test scenarios from case descriptions
# ============================================================================
"""Top-level scenarios and the vector files that the testbench reads.

Each case writes host.txt (APB and control script), beats.txt (stream
source) and expect.txt (expected reports). The lines below are those that
the cell contexts add or change. Every other line keeps its meaning, and a
case that uses context 0 alone differs from the files of a block without
contexts only in its addresses, in the setup writes of the global page and
in the CAPS value.

Addresses
---------

W, WE, WS, R, RE and POLL carry a 15-bit byte address in four hex digits,
the whole value of paddr_i. Bits 14:12 select the page (0 for the global
page, c + 1 for context c) and bits 11:0 the offset. A one-context case
reaches context 0 at 0x1000 to 0x1FFF, and its setup writes QUOTA[1..3] = 0,
QUOTA[0] = 16 and the global CTRL.ENABLE before the ring of context 0.

Host commands
-------------

RING base size [c]
    Geometry of the ring of context c (0 when left out) for the scoreboard
    and the memory model. It pauses the poller of that ring, and the parsed
    and consumed positions of the ring restart at zero.
RINGGO [c], PAUSE [c], DRAINCONS [c]
    As before, for the ring of context c.
STALL n [c], CONSDELAY n [c]
    Consumer stall and consumer delay of the ring of context c.
WAITREP n [c]
    Without c, wait until n reports of the current global section are seen
    over all rings. With c, wait until n reports of context c are seen in
    its current context section.
CTXRESET c [DEFER]
    Placed directly before the CMD write that resets context c. The poller
    of ring c stops and the context section of c is closed. The reports of
    c seen in it must be a prefix of its expected list, and the rest are
    counted as cut off, as for RESET. Ring c then has no geometry until the
    next RING with c, which opens the next context section of c. The CMD
    write is followed back to back by a STATUS read that must show
    RESETTING. Without DEFER, STATUS is then polled back to back until
    RESETTING falls, and the reset state is read. With DEFER the testbench
    goes on with the script, so a WHOLD 0 can release a burst that keeps the
    context resetting, and the poll waits for CTXWAIT c.
CTXWAIT c
    Ends a CTXRESET c DEFER. STATUS is polled back to back until RESETTING
    falls and the reset state is read. Every read that shows RESETTING must
    have its setup phase within 128 cycles of the later of the access phase
    and the last write response of ring c. It should directly follow the
    release of the hold, because the bound is checked only at those reads.
WHOLD v
    With v = 1 the memory model holds WREADY low from the next cycle, for
    every burst, until a WHOLD 0. AWREADY and BVALID keep their own timing.
WAITAW c
    Wait until a write address handshake whose address lies in the ring of
    context c is taken at or after the cycle of this command.
MEMSTALL c aw w b
    AWREADY and WREADY stall percentages and the largest B delay in cycles
    for the bursts into the ring of context c, in place of the plusargs. The
    W beats of a burst follow the order of the address handshakes.
MEMERR key base size resp
    Unchanged. A region inside one ring injects the error into that ring.
LINERATE first last
    Latency reference of packets first + 1 to last (TLAST numbers of the
    source). Packet k is timed from the last beat of packet first plus the
    beats of packets first + 1 to k at one beat per cycle, its line-rate
    last beat. LATENCY lines then give that latency for those packets.

Source lines
------------

B gap tuser last data keeps its fields. TUSER has 24 bits, and bits 23:22
hold the context. A multi-context case prints it in six hex digits and a
one-context case in five.

Expected reports
----------------

S n
    Global section, ended by RESET (rst_ni), as before.
T c
    The expected reports of context c that follow belong to its next
    context section, opened after the matching CTXRESET c (the k-th T c
    line belongs to the k-th CTXRESET c).
E count packet [c order]
A count alt_count packet [c order]
    A multi-context case gives every report its context c and its place in
    the processing order. The reports of context c are compared, in the
    order listed, with the records of ring c. Without the two fields the
    report belongs to context 0 with order -1.

Cross-context order
-------------------

Every report with order 0 or more comes from a context whose ring never
waits for room, never halts and is never disabled in that case. The
testbench attributes every write address handshake to the ring whose region
holds it, and takes the start of a report as the handshake at its header
slot (the last one, for a report that is written again after a resume).
The starts of the reports with order 0 or more must follow increasing
order. Order -1 puts no constraint across contexts, for example a report of
a context whose ring is stuck or an occasion aborted by a write that is not
synchronized with the stream.
"""

import math

import numpy as np

from dv.model import lnt_model as lm
from dv.stim import beams as bm
from dv.stim import lnt_stim as st
from dv.stim.lnt_stim import Interferer, Signal, Ue

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------


def threshold_for(desc):
    """Q8.8 threshold a little above the noise-only peak ratio."""
    terms = max(1, desc.streams * desc.groups)
    ratio = 1.0 + 3.5 / math.sqrt(terms) + 4.0 / terms
    return min(0xFFFF, int(round(ratio * 256)))


def build_desc(sc, spec, tag):
    """Descriptor from a case entry; streams "full" uses every stream of the build."""
    spec = dict(spec)
    streams = spec.pop("streams", "full")
    log2 = sc.num_streams.bit_length() - 1 if streams == "full" else int(streams).bit_length() - 1
    symbols = spec.pop("symbols", 4)
    ncoh = spec.pop("ncoh", 1)
    groups = spec.pop("groups", symbols // ncoh if ncoh else symbols)
    roots = spec.pop("roots", [1])
    ncs = spec.pop("ncs", 13)
    shifts = spec.pop("shifts", 8)
    cs_set = spec.pop("cs_set", lm.CS_UNRESTRICTED)
    searched = len(roots) * shifts
    if cs_set != lm.CS_UNRESTRICTED:
        searched = max(1, restricted_zones(roots, ncs, cs_set))
    desc = lm.Descriptor(tag=tag, lra=spec.pop("lra", 0), kbar=spec.pop("kbar", 2),
                         streams_log2=log2, symbols=symbols, ncoh=ncoh,
                         groups=groups, roots=list(roots), ncs=ncs, shifts=shifts,
                         preambles=spec.pop("preambles", min(64, searched)),
                         window=spec.pop("window", 2), load=spec.pop("load", 64),
                         retry_load=spec.pop("retry_load", 2048),
                         bypass=spec.pop("bypass", 0), timeout=spec.pop("timeout", 4096),
                         cov_src=spec.pop("cov_src", 0), cs_set=cs_set)
    desc.threshold = spec.pop("threshold", threshold_for(desc))
    assert not spec, f"unknown descriptor fields {sorted(spec)}"
    return desc


def restricted_zones(roots, ncs, cs_set):
    """Shifts of every root of a list in a restricted set, summed."""
    if ncs <= 0:
        return 0
    return sum(len(lm.shift_plan(lm.shift_distance(u)[0], ncs, cs_set)) for u in roots)


def build_signal(spec):
    spec = dict(spec or {})
    ues = [Ue(**u) for u in spec.pop("ues", [])]
    intfs = [Interferer(**i) for i in spec.pop("interferers", [])]
    sig = Signal(ues=ues, interferers=intfs, **spec)
    return sig


def random_signal(rng, desc, interferer_db=None, ues=None, comb=False, guard="random"):
    count = int(rng.integers(0, 4)) if ues is None else ues
    out = []
    for _ in range(count):
        out.append(Ue(root_entry=int(rng.integers(0, len(desc.roots))),
                      shift=int(rng.integers(0, desc.shifts)),
                      delay=float(rng.uniform(0, max(1.0, desc.ncs_eff - 1.0))),
                      snr_db=float(rng.uniform(-22.0, -6.0)),
                      taps=int(rng.integers(1, 3))))
    intfs = []
    if interferer_db is not None:
        intfs.append(Interferer(inr_db=interferer_db, comb=comb))
    return Signal(ues=out, interferers=intfs, noise_rms=2.0 ** float(rng.uniform(9, 14)),
                  mantissa_bits=int(rng.choice([9, 12, 14, 16])), guard=guard)


class Tags:
    def __init__(self, start=1):
        self.value = start

    def next(self):
        tag = self.value
        self.value = (self.value + 1) & 0xFF or 1
        return tag


# ----------------------------------------------------------------------------
# Functional tests
# ----------------------------------------------------------------------------


def scenario_occasions(sc, case):
    """Push and send a list of described occasions, optionally in waves."""
    sc.setup(ring_size=case.get("ring_size", 1024))
    tags = Tags(case.get("first_tag", 1))
    for item in case["occasions"]:
        repeat = item.get("repeat", 1)
        for _ in range(repeat):
            desc = build_desc(sc, item["desc"], tags.next())
            if sc.num_streams < desc.streams:
                continue
            occ = sc.push(item.get("name", "occasion"), desc, build_signal(item.get("signal")),
                          expect_reason=0)
            sc.send_occasion(occ, order=item.get("order", "random"))
            if item.get("drain", False):
                sc.wait_reports(len(sc.block.entries))
    return 0


def scenario_pairs(sc, case):
    """Back-to-back B4 pairs at a fixed period."""
    sc.setup(ring_size=1024)
    tags = Tags(1)
    period = case["period"]
    for pair in range(case["pairs"]):
        sc.host.append(f"AT {pair * period + 1000}")
        occs = []
        for _ in range(2):
            desc = build_desc(sc, case["desc"], tags.next())
            sig = random_signal(sc.rng, desc, 20.0, ues=2, guard=case.get("guard", "random"))
            occs.append(sc.push("pair", desc, sig, expect_reason=0))
        for occ in occs:
            sc.send(sc.beats_of(occ, "natural"), gap_max=0)
    return case["latency_limit"]


def scenario_ring(sc, case):
    size = 66
    sc.setup(ring_size=size)
    tags = Tags(1)
    big = dict(streams=1, symbols=1, roots=[5], ncs=2, shifts=64, preambles=64, threshold=0,
               window=0)
    small = dict(streams=1, symbols=1, roots=[7], ncs=17, shifts=8, threshold=0, window=1)

    # Reports of 65 records in a ring of 66: each needs an empty ring.
    for _ in range(2):
        occ = sc.push("full_report", build_desc(sc, big, tags.next()),
                      Signal(ues=[Ue(0, 3, 1.0, -3.0)]), expect_reason=0)
        sc.send_occasion(occ)
    sc.wait_reports(2)

    # Abort of an occasion held behind a full ring, later ones queued. Its report
    # may already have started, so either outcome is accepted.
    sc.host.append("STALL 1")
    occ = sc.push("fills_ring", build_desc(sc, big, tags.next()),
                  Signal(ues=[Ue(0, 9, 0.5, -3.0)]), expect_reason=0)
    sc.send_occasion(occ)
    held = sc.push("held", build_desc(sc, small, tags.next()),
                   Signal(ues=[Ue(0, 1, 2.0, 0.0)]), expect_reason=0)
    sc.send_occasion(held)
    for _ in range(2):
        desc = build_desc(sc, dict(streams=2, symbols=2, roots=[9]), tags.next())
        later = sc.push("later", desc, random_signal(sc.rng, desc, 10.0, ues=1),
                        expect_reason=0)
        sc.send_occasion(later)
    sc.poll(st.REG_STATUS, st.STATUS_RING_FULL, st.STATUS_RING_FULL)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_RING_FULL, st.IRQ_RING_FULL)
    sc.block.mark_reported(3)
    sc.wait(3000)
    sc.abort_either(held, held.desc.tag)
    sc.write(st.REG_IRQ_STATUS, 0xFF)
    sc.host.append("STALL 0")
    sc.wait_reports(len(sc.block.entries))

    # Fill with the consumer stalled, then drain.
    sc.host.append("STALL 1")
    occs = []
    for _ in range(case.get("fill", 10)):
        desc = build_desc(sc, small, tags.next())
        occs.append(sc.push("fill", desc, Signal(ues=[Ue(0, 1, 2.0, 0.0)]), expect_reason=0))
    for occ in occs:
        sc.send_occasion(occ)
    sc.poll(st.REG_STATUS, st.STATUS_RING_FULL, st.STATUS_RING_FULL)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_RING_FULL, st.IRQ_RING_FULL)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_RING_FULL)
    sc.host.append("STALL 0")
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_STATUS, 0, st.STATUS_RING_FULL)
    return 0


def small_desc(sc, tag, **kw):
    spec = dict(streams=2, symbols=2, roots=[11], ncs=17, shifts=8)
    spec.update(kw)
    return build_desc(sc, spec, tag)


def scenario_errors(sc, case):
    sc.setup(ring_size=512)
    sc.write(st.REG_RING_SIZE, 600, error=True)
    sc.read(st.REG_RING_SIZE, 512)
    tags = Tags(0x10)

    def good(name="good", **kw):
        desc = small_desc(sc, tags.next(), **kw)
        occ = sc.push(name, desc, random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)
        return occ

    def checked_pair(corrupt):
        """A malformed packet followed by an intact occasion."""
        sc.wait_reports(len(sc.block.entries))
        bad = good("bad")
        nxt = good("next")
        beats = sc.beats_of(bad, "natural")
        corrupt(bad, beats)
        sc.send(beats)
        sc.send_occasion(nxt)
        return bad, nxt

    row = 36

    # row length: stream changes before the row is complete
    checked_pair(lambda o, b: b.__delitem__(slice(20, row)))
    # row length: TLAST inside a row
    def tlast_inside(o, b):
        del b[50:]
        b[-1][2] = 1
    checked_pair(tlast_inside)
    # row range: stream index beyond the stream count
    def out_of_range(o, b):
        for beat in b[row:2 * row]:
            beat[1] = (beat[1] & ~0xF) | 2
    checked_pair(out_of_range)
    # duplicate row
    def duplicate(o, b):
        b[row:row] = [list(x) for x in b[:row]]
    checked_pair(duplicate)
    # rows missing at TLAST
    def missing(o, b):
        del b[row:2 * row]
    checked_pair(missing)
    # overrun: every row, no TLAST, one more row
    def overrun(o, b):
        b[-1][2] = 0
        extra = [list(x) for x in b[:row]]
        extra[-1][2] = 1
        b.extend(extra)
    checked_pair(overrun)
    # truncated: a new tag inside an open packet
    sc.wait_reports(len(sc.block.entries))
    bad = good("truncated")
    nxt = good("after_truncated")
    sc.send(sc.beats_of(bad, "natural")[:70])
    sc.send_occasion(nxt)
    # lost TLAST followed by a good packet
    bad = good("lost_tlast")
    nxt = good("after_lost_tlast")
    beats = sc.beats_of(bad, "natural")
    beats[-1][2] = 0
    sc.send(beats)
    sc.send_occasion(nxt)
    # timeout inside a packet, rest of the packet discarded
    sc.wait_reports(len(sc.block.entries))
    bad = good("timeout", timeout=300)
    nxt = good("after_timeout")
    beats = sc.beats_of(bad, "natural")
    sc.send(beats[:40], gap_max=0)
    sc.source_gap(1200)
    sc.send(beats[40:], gap_max=0)
    sc.send_occasion(nxt)
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_IRQ_STATUS, st.IRQ_OCC_ERROR | st.IRQ_REPORT, st.IRQ_OCC_ERROR | st.IRQ_REPORT)
    sc.write(st.REG_IRQ_STATUS, 0xFF)

    # unmatched tag: discarded and counted, the waiting descriptor keeps its place
    nxt = good("after_unmatched")
    stray_desc = lm.Descriptor(**{**nxt.desc.__dict__, "tag": 0xEE})
    stray_occ = st.Occasion("stray", stray_desc, nxt.rows)
    sc.send(sc.beats_of(stray_occ, "natural"))
    sc.send_occasion(nxt)
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_DISCARDS, 1)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_DISCARD, st.IRQ_DISCARD)

    # swapped occasion order
    first = good("swap_first")
    second = good("swap_second")
    sc.send_occasion(second)
    sc.send_occasion(first)
    third = good("after_swap")
    sc.send_occasion(third)
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_DISCARDS, 2)
    sc.write(st.REG_IRQ_STATUS, 0xFF)

    # abort while waiting with no beat
    target = good("abort_waiting")
    nxt = good("after_abort_waiting")
    sc.abort(target.desc.tag)
    sc.send_occasion(nxt)
    # abort with a wrong tag
    target = good("abort_miss")
    sc.abort(0xEF, expect_hit=False)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_ABORT_MISS, st.IRQ_ABORT_MISS)
    sc.send_occasion(target)
    sc.wait_reports(len(sc.block.entries))
    # abort with the packet open
    target = good("abort_open", timeout=0)
    nxt = good("after_abort_open")
    beats = sc.beats_of(target, "natural")
    key = 10
    sc.send(beats[:50])
    sc.source_mark(key)
    hold = sc.keys
    sc.keys += 1
    sc.source.append(f"H {hold}")
    sc.wait_source(key)
    sc.wait(50)
    sc.abort(target.desc.tag)
    sc.host.append(f"SIGNAL {hold}")
    sc.send(beats[50:])
    sc.send_occasion(nxt)
    # abort in processing, the next occasion queued behind it
    desc = build_desc(sc, dict(streams="full", symbols=12, roots=[1, 2, 3, 4, 5, 6, 7, 8],
                               ncs=17, shifts=8), tags.next())
    target = sc.push("abort_processing", desc, random_signal(sc.rng, desc, 10.0, ues=1),
                     expect_reason=0)
    nxt = good("after_abort_processing")
    sc.wait_reports(len(sc.block.entries) - 2)
    sc.send_occasion(target)
    sc.source_mark(key + 1)
    sc.send_occasion(nxt)
    sc.wait_source(key + 1)
    sc.wait(200)
    sc.abort(target.desc.tag)
    sc.wait_reports(len(sc.block.entries))
    sc.write(st.REG_IRQ_STATUS, 0xFF)

    # push rejects, one per reason in table order
    scenario_push_rejects(sc, tags)

    # bus error, relocation and resume
    sc.wait_reports(len(sc.block.entries))
    sc.poll(st.REG_STATUS, st.STATUS_IDLE, st.STATUS_IDLE)
    sc.write(st.REG_CTRL, 1)
    bus_error_case(sc, good)

    # SLVERR on the relocated ring, relocated again while halted
    sc.wait_reports(len(sc.block.entries))
    sc.host.append("MEMERR 1 90000000 1000 2")
    occ = good("slave_error", roots=[13], threshold=0)
    sc.send_occasion(occ)
    sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_BUS_ERROR, st.IRQ_BUS_ERROR)
    sc.write(st.REG_IRQ_STATUS, 0xFF)
    third = 0x1_2345_6000
    sc.host.append(f"RING {third:010x} 66")
    sc.write(st.REG_RING_BASE_LO, third & 0xFFFFFFFF)
    sc.write(st.REG_RING_BASE_HI, third >> 32)
    sc.write(st.REG_RING_SIZE, 66)
    sc.write(st.REG_RING_CONS, 0)
    sc.write(st.REG_CMD, 4)
    sc.host.append("RINGGO")
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_STATUS, 0, st.STATUS_HALTED)
    sc.read(st.REG_IRQ_STATUS, 0, st.IRQ_BUS_ERROR)
    return 0


def bus_error_case(sc, good):
    """Ring in a DECERR region, relocated while halted, report written again."""
    bad_base = 0x40_0000_0000 - 0x10_0000
    good_base = 0x9000_0000
    sc.host.append(f"MEMERR 0 {bad_base:x} 100000 3")
    sc.host.append(f"RING {bad_base:010x} 128")
    sc.write(st.REG_RING_BASE_LO, bad_base & 0xFFFFFFFF)
    sc.write(st.REG_RING_BASE_HI, bad_base >> 32)
    sc.write(st.REG_RING_SIZE, 128)
    sc.write(st.REG_RING_CONS, 0)
    sc.write(st.REG_CTRL, 3)
    sc.read(st.REG_CTRL, 3)
    sc.read(st.REG_RING_PROD, 0)
    sc.host.append("RINGGO")
    occ = good("bus_error", roots=[11, 12], ncs=13, shifts=10, preambles=20, threshold=0)
    sc.send_occasion(occ)
    sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_BUS_ERROR, st.IRQ_BUS_ERROR)
    sc.read(st.REG_RING_PROD, 0)
    sc.host.append(f"RING {good_base:010x} 200")
    sc.write(st.REG_RING_BASE_LO, good_base & 0xFFFFFFFF)
    sc.write(st.REG_RING_BASE_HI, good_base >> 32)
    sc.write(st.REG_RING_SIZE, 200)
    sc.write(st.REG_CMD, 4)
    sc.host.append("RINGGO")
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_STATUS, 0, st.STATUS_HALTED)

    # the next occasion goes to the relocated ring
    occ = good("after_resume")
    sc.send_occasion(occ)


def scenario_bus_error(sc, case):
    sc.global_setup()
    sc.read(st.REG_ID, st.ID_VALUE)
    sc.write(st.REG_IRQ_ENABLE, 0xFF)
    sc.enable = 1
    tags = Tags(0x60)

    def good(name="good", **kw):
        desc = small_desc(sc, tags.next(), **kw)
        return sc.push(name, desc, random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)

    sc.write(st.REG_CTRL, 1)
    bus_error_case(sc, good)

    # SLVERR on the relocated ring, relocated again while halted
    sc.wait_reports(len(sc.block.entries))
    sc.host.append("MEMERR 1 90000000 1000 2")
    occ = good("slave_error", roots=[13], threshold=0)
    sc.send_occasion(occ)
    sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_BUS_ERROR, st.IRQ_BUS_ERROR)
    sc.write(st.REG_IRQ_STATUS, 0xFF)
    third = 0x1_2345_6000
    sc.host.append(f"RING {third:010x} 66")
    sc.write(st.REG_RING_BASE_LO, third & 0xFFFFFFFF)
    sc.write(st.REG_RING_BASE_HI, third >> 32)
    sc.write(st.REG_RING_SIZE, 66)
    sc.write(st.REG_RING_CONS, 0)
    sc.write(st.REG_CMD, 4)
    sc.host.append("RINGGO")
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_STATUS, 0, st.STATUS_HALTED)
    sc.read(st.REG_IRQ_STATUS, 0, st.IRQ_BUS_ERROR)
    return 0


def scenario_push_rejects(sc, tags):
    base = dict(streams=2, symbols=2, roots=[11], ncs=17, shifts=8)

    def reject(reason, roots_field=None, write_roots=True, **kw):
        spec = dict(base)
        spec.update(kw)
        desc = build_desc(sc, spec, tags.next())
        sc.push(f"reject_{lm.REJECT_NAMES[reason]}", desc, expect_reason=reason,
                roots_field=roots_field, write_roots=write_roots)

    # queue full: one occasion in processing, fifteen waiting, a seventeenth root list
    desc = build_desc(sc, dict(streams="full", symbols=12, roots=[21, 22, 23, 24], ncs=17,
                               shifts=8), tags.next())
    running = sc.push("running", desc, random_signal(sc.rng, desc, 10.0, ues=2),
                      expect_reason=0)
    sc.send_occasion(running)
    waiting = []
    for _ in range(15):
        d = build_desc(sc, dict(streams=1, symbols=1, roots=[31], ncs=17, shifts=8), tags.next())
        waiting.append(sc.push("queued", d, random_signal(sc.rng, d, None, ues=1),
                               expect_reason=0))
    sc.read(st.REG_STATUS, (16 << 4) | (1 << 3), 0x1F8)
    reject(1, roots=[100, 101, 102, 103, 104, 105, 106, 107, 108, 109, 110, 111, 112, 113, 114, 115, 116])
    sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT, st.IRQ_PUSH_REJECT)
    for occ in waiting:
        sc.send_occasion(occ)
    sc.wait_reports(len(sc.block.entries))
    sc.write(st.REG_IRQ_STATUS, 0xFF)

    # disabled
    sc.write_global(st.GLOBAL_CTRL, 0)
    reject(2)
    sc.write_global(st.GLOBAL_CTRL, 1)

    reject(3, kbar=6)
    reject(4, streams=2 * sc.num_streams)
    reject(5, symbols=0, ncoh=1)
    reject(5, symbols=13, ncoh=1)
    reject(5, symbols=4, ncoh=2, groups=3)
    reject(5, symbols=4, ncoh=0, groups=4)
    fit_desc = dict(lra=1, kbar=0, symbols=4, ncs=26, shifts=8, roots=[11], streams="full")
    reject(6, **fit_desc)

    # roots: zero roots, an entry not written since the last accepted push, u of LRA
    occ = sc.push("accepted_before_roots", build_desc(sc, dict(base), tags.next()),
                  Signal(ues=[Ue(0, 4, 2.0, -3.0)]), expect_reason=0)
    sc.send_occasion(occ)
    desc = build_desc(sc, dict(base), tags.next())
    sc.push("reject_ROOTS_zero", desc, expect_reason=7, roots_field=0)
    desc = build_desc(sc, dict(base, roots=[11, 12]), tags.next())
    sc.write(st.REG_ROOT, 11)
    sc.root_written[0] = True
    sc.push("reject_ROOTS_unwritten", desc, expect_reason=7, write_roots=False)
    reject(7, roots=[11, 139])
    sc.write(st.REG_ROOT + 8, 0, error=True)
    sc.write(st.REG_ROOT + 8, 839, error=True)

    reject(8, shifts=0)
    reject(8, ncs=140, shifts=1)
    reject(8, ncs=20, shifts=7)
    reject(9, preambles=0)
    reject(9, preambles=9)
    reject(10, load=16385)
    reject(10, load=16000, retry_load=385)
    limit = free_symbol_limit(sc, 0)
    reject(12, streams="full", symbols=limit - 1, ncoh=limit - 1, cov_src=1)

    # the same fields accepted
    desc = build_desc(sc, dict(base, load=16000, retry_load=384), tags.next())
    occ = sc.push("accepted_after_rejects", desc, random_signal(sc.rng, desc, 5.0, ues=1),
                  expect_reason=0)
    sc.send_occasion(occ)


def scenario_reset(sc, case):
    sc.setup(ring_size=256)
    tags = Tags(1)
    occs = []
    for i in range(3):
        desc = build_desc(sc, dict(streams="full", symbols=4, roots=[3, 4], ncs=17, shifts=8),
                          tags.next())
        occs.append(sc.push("before_reset", desc, random_signal(sc.rng, desc, 15.0, ues=2),
                            expect_reason=0))
    sc.send_occasion(occs[0])
    sc.send_occasion(occs[1])
    beats = sc.beats_of(occs[2], "natural")
    sc.send(beats[:len(beats) // 2])
    sc.source_mark(1)
    sc.send(beats[len(beats) // 2:])
    sc.wait_reports(1)
    sc.wait_source(1)
    sc.reset(keep=1)

    sc.setup(ring_size=128, ring_base=0x8000_4000)
    desc = build_desc(sc, dict(streams="full", symbols=4, roots=[3, 4], ncs=17, shifts=8),
                      tags.next())
    occ = sc.push("after_reset", desc, random_signal(sc.rng, desc, 15.0, ues=2), expect_reason=0)
    sc.send_occasion(occ)

    # reset in the Cholesky factorization, the next occasion queued and half received
    sc.wait_reports(len(sc.block.entries))
    kept = len(sc.block.entries)
    occs = []
    for _ in range(2):
        desc = build_desc(sc, dict(streams="full", symbols=4, roots=[5], ncs=17, shifts=8),
                          tags.next())
        occs.append(sc.push("reset_in_cholesky", desc, random_signal(sc.rng, desc, 15.0, ues=1),
                            expect_reason=0))
    sc.send_occasion(occs[0])
    beats = sc.beats_of(occs[1], "natural")
    sc.send(beats[:len(beats) // 2])
    sc.host.append("WAITCHOL")
    sc.reset(keep=kept)
    sc.host.append("COVERED chol_reset")

    sc.setup(ring_size=128, ring_base=0x8000_8000)
    desc = build_desc(sc, dict(streams="full", symbols=4, roots=[3, 4], ncs=17, shifts=8),
                      tags.next())
    occ = sc.push("after_second_reset", desc, random_signal(sc.rng, desc, 15.0, ues=2),
                  expect_reason=0)
    sc.send_occasion(occ)
    return 0


def scenario_corner(sc, case):
    sc.setup(ring_size=1024)
    tags = Tags(0x40)
    full = "full"

    # rank-deficient covariance from two identical streams
    for want in ("retry", "fallback"):
        for attempt in range(200):
            load, retry = (0, 4096) if want == "retry" else (0, 0)
            desc = build_desc(sc, dict(streams=full, symbols=2, roots=[29], ncs=17, shifts=8,
                                       load=load, retry_load=retry), tags.value)
            sig = Signal(ues=[Ue(0, 2, 3.0, -6.0)], interferers=[Interferer(10.0)],
                         noise_rms=2.0 ** 11, copy_stream=0)
            rows = st.make_rows(sc.rng, desc, sig)
            res = lm.process_packet(desc, rows)
            flags = res.flags & (lm.FLAG_RETRY | lm.FLAG_FALLBACK)
            if (want == "retry" and flags == lm.FLAG_RETRY) or \
                    (want == "fallback" and flags == (lm.FLAG_RETRY | lm.FLAG_FALLBACK)):
                break
        else:
            raise RuntimeError(f"no stimulus gives a Cholesky {want}")
        tags.next()
        occ = sc.push(f"rank_deficient_{want}", desc, rows=rows, expect_reason=0)
        sc.send_occasion(occ)

    # near-far interferer 40 dB up, saturating block exponents
    desc = build_desc(sc, dict(streams=full, symbols=4, roots=[37, 38], ncs=17, shifts=8),
                      tags.next())
    sig = Signal(ues=[Ue(0, 5, 4.2, 0.0), Ue(1, 2, 9.0, -3.0)],
                 interferers=[Interferer(40.0)], noise_rms=2.0 ** 24, mantissa_bits=16)
    occ = sc.push("near_far", desc, sig, expect_reason=0)
    sc.send_occasion(occ)

    # preambles at the edges of their zones
    for delay in (0.05, 12.9, 16.6):
        desc = build_desc(sc, dict(streams=full, symbols=2, roots=[41], ncs=17, shifts=8),
                          tags.next())
        sig = Signal(ues=[Ue(0, 3, delay, -3.0)])
        occ = sc.push("zone_edge", desc, sig, expect_reason=0)
        sc.send_occasion(occ)

    # 16-bit full-scale guard subcarriers leave the report unchanged
    desc = build_desc(sc, dict(streams=full, symbols=2, roots=[43], ncs=17, shifts=8, kbar=2),
                      tags.value)
    sig = Signal(ues=[Ue(0, 1, 3.0, -4.0)], guard="zero", noise_rms=2.0 ** 10,
                 mantissa_bits=14)
    state = np.random.default_rng(99)
    rows_zero = st.make_rows(state, desc, sig)
    state = np.random.default_rng(99)
    sig_full = Signal(**{**sig.__dict__, "guard": "full"})
    rows_full = st.make_rows(state, desc, sig_full)
    a = lm.report_records(lm.process_packet(desc, rows_zero), 0, 0)
    b = lm.report_records(lm.process_packet(desc, rows_full), 0, 0)
    assert a == b, "model report depends on guard subcarriers"
    for rows in (rows_zero, rows_full):
        d = build_desc(sc, dict(streams=full, symbols=2, roots=[43], ncs=17, shifts=8, kbar=2),
                       tags.next())
        occ = sc.push("guard", d, rows=rows, expect_reason=0)
        sc.send_occasion(occ)
    # 16-bit full-scale guards, kbar 2: stored as the specification writes
    desc = build_desc(sc, dict(streams=full, symbols=2, roots=[43], ncs=17, shifts=8, kbar=2),
                      tags.next())
    sig = Signal(ues=[Ue(0, 1, 3.0, -4.0)], guard="full", noise_rms=2.0 ** 10, mantissa_bits=16)
    occ = sc.push("guard_16bit", desc, sig, expect_reason=0)
    sc.send_occasion(occ)

    # IRC bypass
    desc = build_desc(sc, dict(streams=full, symbols=4, roots=[47], ncs=17, shifts=8, bypass=1),
                      tags.next())
    occ = sc.push("bypass", desc, random_signal(sc.rng, desc, 10.0, ues=2), expect_reason=0)
    sc.send_occasion(occ)
    return 0


# ----------------------------------------------------------------------------
# Second occasion started during the first one's Cholesky retry
# ----------------------------------------------------------------------------

RETRY_FIRST = dict(streams="full", symbols=2, roots=[29], ncs=17, shifts=8, load=0)
RETRY_SECOND = dict(symbols=4, ncoh=2, kbar=4, roots=[53, 54], ncs=23, shifts=5, preambles=10,
                    window=3, load=700, retry_load=1500, threshold=0x80, timeout=6000)
RETRY_LOADS = {"retry": 3000, "fallback": 0}
RETRY_FLAGS = {"retry": lm.FLAG_RETRY, "fallback": lm.FLAG_RETRY | lm.FLAG_FALLBACK}
RETRY_DRAWS = 200

# A packet sent after a gap of g cycles ends g + 2 cycles after its own beat
# count past the last beat of the packet before it.
PACKET_TURN = 2

# Left in the staging registers after the second push and never pushed, so a
# copy of staging values into either occasion changes its report.
RETRY_STAGED = lm.Descriptor(tag=0xEE, lra=1, kbar=7, streams_log2=0, symbols=1, ncoh=1,
                             groups=1, roots=[401, 402, 403], ncs=100, shifts=2, preambles=6,
                             threshold=0xFFFF, window=9, load=8000, retry_load=8000, bypass=1,
                             timeout=5)
SAMPLED_FIELDS = (("load", "retry_load"), ("threshold",), ("window",), ("bypass",))


def keeps_own_config(desc, rows, others):
    """True when the LOAD pair, THRESHOLD, WINDOW or bypass of any other configuration
    would change the model report of the occasion."""
    own = lm.report_records(lm.process_packet(desc, rows), 0, 0)
    for other in others:
        for fields in SAMPLED_FIELDS:
            values = {name: getattr(other, name) for name in fields}
            if all(getattr(desc, name) == value for name, value in values.items()):
                continue
            changed = lm.Descriptor(**{**desc.__dict__, **values})
            if lm.report_records(lm.process_packet(changed, rows), 0, 0) == own:
                return False
    return True


def retry_first(sc, tag, want, others):
    """Two identical last streams, so the first Cholesky attempt fails at its last column."""
    desc = build_desc(sc, dict(RETRY_FIRST, retry_load=RETRY_LOADS[want]), tag)
    for _ in range(RETRY_DRAWS):
        ue = Ue(0, int(sc.rng.integers(0, desc.shifts)), float(sc.rng.uniform(0.5, 15.5)), -6.0)
        sig = Signal(ues=[ue], interferers=[Interferer(10.0)], noise_rms=2.0 ** 11,
                     copy_stream=desc.streams - 2)
        rows = st.make_rows(sc.rng, desc, sig)
        flags = lm.process_packet(desc, rows).flags & (lm.FLAG_RETRY | lm.FLAG_FALLBACK)
        if flags == RETRY_FLAGS[want] and keeps_own_config(desc, rows, others):
            return desc, rows
    raise RuntimeError(f"no stimulus gives a Cholesky {want} that depends on its own loading")


def retry_second(sc, desc, others):
    for _ in range(RETRY_DRAWS):
        rows = st.make_rows(sc.rng, desc, random_signal(sc.rng, desc, 10.0, ues=2))
        if keeps_own_config(desc, rows, others):
            return rows
    raise RuntimeError("no stimulus for the second occasion depends on its own configuration")


def retry_window(sc, desc):
    """Offsets from the first occasion's last beat at which a second packet that ends there
    starts its covariance inside the first occasion's retry, when the first finds every unit
    free."""
    times = lm.phase_times(desc, sc.num_streams, rs_lanes(sc), attempts=2)
    low = times["covariance"] + lm.CHOL_CYCLES[desc.streams]
    return low, times["covariance"] + times["cholesky"]


def scenario_retry_overlap(sc, case):
    """Second occasion whose packet ends at a sweep of offsets around the first one's retry."""
    sc.setup(ring_size=1024)
    tags = Tags(0x90)
    template = build_desc(sc, RETRY_FIRST, 0)
    low, high = retry_window(sc, template)
    margin = max(64, (high - low) // 2)
    offsets = np.linspace(low - margin, high + margin, case["offsets"]).round().astype(int)
    pairs = [("retry", int(offset)) for offset in offsets]
    pairs.append(("fallback", (low + high) // 2))
    print(f"retry window {low} to {high} cycles after the first occasion's last beat, "
          f"offsets {', '.join(str(offset) for _, offset in pairs)}")

    packet = 0
    for want, offset in pairs:
        sc.wait_reports(len(sc.block.entries))
        first_tag, second_tag = tags.next(), tags.next()
        second = build_desc(sc, dict(RETRY_SECOND, streams=sc.num_streams // 2), second_tag)
        first, first_rows = retry_first(sc, first_tag, want, [second, RETRY_STAGED])
        second_rows = retry_second(sc, second, [first, RETRY_STAGED])
        occ = sc.push(f"first_{want}", first, rows=first_rows, expect_reason=0)
        nxt = sc.push("second", second, rows=second_rows, expect_reason=0)
        sc.write_descriptor(RETRY_STAGED)
        sc.sync()

        # the gap puts the second last beat at the offset
        beats = sc.beats_of(nxt, "natural")
        gap = offset - len(beats) - PACKET_TURN
        assert gap >= 0, f"offset {offset} is shorter than the second packet"
        sc.send(sc.beats_of(occ, "natural"), gap_max=0)
        sc.source_gap(gap)
        sc.send(beats, gap_max=0)
        sc.host.append(f"OVERLAP {packet} {packet + 1} {low} {high}")
        packet += 2
    sc.host.append(f"OVERLAPMIN {case['min_inside']}")
    return 0


def scenario_abort(sc, case):
    """Abort at staggered delays after the last beat, the next occasion queued."""
    sc.setup(ring_size=256)
    tags = Tags(0x70)
    big = dict(streams="full", symbols=12, roots=[1, 2, 3, 4, 5, 6, 7, 8], ncs=17, shifts=8)
    for mark, delay in enumerate(case["delays"]):
        sc.wait_reports(len(sc.block.entries))
        desc = build_desc(sc, big, tags.next())
        target = sc.push("abort_target", desc, random_signal(sc.rng, desc, 15.0, ues=2),
                         expect_reason=0)
        desc = small_desc(sc, tags.next())
        nxt = sc.push("queued", desc, random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)
        sc.send_occasion(target)
        sc.source_mark(mark)
        sc.send_occasion(nxt)
        sc.wait_source(mark)
        sc.wait(delay)
        sc.abort(target.desc.tag)
    return 0


# ----------------------------------------------------------------------------
# Ring geometry, duplicate tags and occasions behind a stalled ring
# ----------------------------------------------------------------------------

STATUS_WRITER_BUSY = 1 << 9
STATUS_QUEUE_COUNT = 0x1F << 4
REJECT_TAG = 11
TOP_OF_SPACE = 1 << 40
FULL_REPORT = dict(streams=1, symbols=1, roots=[5], ncs=2, shifts=64, preambles=64,
                   threshold=0, window=0)
SHORT_REPORT = dict(streams=1, symbols=1, roots=[7], ncs=17, shifts=8, threshold=0, window=1)
CHOL_CYCLES = {1: 32, 2: 66, 4: 147, 8: 332, 16: 1113}


def phase_cycles(sc, desc):
    """Processing time of an occasion that finds every unit free."""
    n = desc.streams
    lanes = 2 if sc.num_streams == 16 else 1
    length = desc.length
    points = desc.nfft
    beats = -(-(desc.kbar + length) // 4)
    half = sc.num_streams // 2
    total = 20 + desc.symbols * length * max((n + 1) / 2, 1.5) + 200
    total += 2 * CHOL_CYCLES[n]
    total += desc.groups * -(-beats // half) * (n * (n + 1) + half + 4) + 600
    total += len(desc.roots) * desc.groups * -(-n // lanes) * points // 4 + 250
    total += (129 if points == 256 else 469) + (400 if points == 256 else 1400)
    return int(total)


def report_length(occ):
    return len(lm.report_records(occ.entry.result, occ.desc.tag, occ.entry.seq))


def hold_source(sc, mark):
    """Mark the source here and hold it until the host signals the key returned."""
    sc.source_mark(mark)
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    return key


def halt_on_decerr(sc, occ, base, size):
    sc.host.append(f"MEMERR 0 {base:x} {16 * size:x} 3")
    sc.send_occasion(occ)
    sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_BUS_ERROR, st.IRQ_BUS_ERROR)
    sc.write(st.REG_IRQ_STATUS, 0xFF)


def scenario_ring_size(sc, case):
    """RING_SIZE below 66 refused in every state, resume refused across the top."""
    sc.global_setup()
    tags = Tags(0x30)
    ring = lm.RingRegisters()
    size = 128

    def good(name):
        desc = small_desc(sc, tags.next(), roots=[11, 12], ncs=13, shifts=10, preambles=20,
                          threshold=0)
        return sc.push(name, desc, random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)

    def write_base(addr):
        sc.write(st.REG_RING_BASE_LO, addr & 0xFFFFFFFF,
                 error=ring.write_base(False, addr & 0xFFFFFFFF))
        sc.write(st.REG_RING_BASE_HI, addr >> 32, error=ring.write_base(True, addr >> 32))

    def write_size(value):
        sc.write(st.REG_RING_SIZE, value, error=ring.write_size(value))

    def check_ring_cfg():
        sc.read(st.REG_IRQ_STATUS, st.IRQ_RING_CFG if ring.ring_cfg else 0, st.IRQ_RING_CFG)
        sc.write(st.REG_IRQ_STATUS, 0xFF)
        ring.ring_cfg = 0

    def refused_sizes():
        for value in (65, 1, 0):
            write_size(value)
            sc.read(st.REG_RING_SIZE, ring.size)
            check_ring_cfg()

    def resume():
        sc.write(st.REG_CMD, 4)
        resumed, _ = ring.resume()
        sc.wait(4)
        sc.read(st.REG_STATUS, 0 if resumed else st.STATUS_HALTED, st.STATUS_HALTED)
        return resumed

    # refused with the ring disabled
    write_size(size)
    refused_sizes()

    # enable the ring, over a region that answers DECERR
    base = 0x8000_0000
    sc.read(st.REG_ID, st.ID_VALUE)
    sc.host.append(f"RING {base:010x} {size}")
    write_base(base)
    sc.write(st.REG_RING_CONS, 0)
    sc.write(st.REG_IRQ_ENABLE, 0xFF)
    sc.write(st.REG_CTRL, 3)
    ring.set_enable(1)
    sc.read(st.REG_CTRL, 1 | (ring.enable << 1))
    sc.host.append("RINGGO")
    sc.enable = 1

    # refused while halted, resume on the unchanged ring
    occ = good("halted")
    halt_on_decerr(sc, occ, base, size)
    ring.halt()
    sc.read(st.REG_RING_PROD, 0)
    refused_sizes()
    sc.read(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
    sc.host.append("MEMERR 0 0 0 0")
    assert resume()
    sc.wait_reports(len(sc.block.entries))
    produced = report_length(occ)
    sc.read(st.REG_RING_PROD, produced)

    # the ring keeps its size across the wrap
    for _ in range(case.get("wrap", 6)):
        occ = good("after_resume")
        sc.send_occasion(occ)
        produced += report_length(occ)
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_RING_PROD, produced % ring.size)
    sc.read(st.REG_RING_SIZE, ring.size)

    # refused while the writer runs, where a valid size gets PSLVERR
    refused_sizes()
    write_size(100)
    sc.read(st.REG_RING_SIZE, ring.size)

    # resume refused while the rewritten ring crosses the top of the address space
    occ = good("halted_again")
    halt_on_decerr(sc, occ, base, size)
    ring.halt()
    sc.host.append("PAUSE")
    write_base(TOP_OF_SPACE - 66 * 16 + 16)
    write_size(66)
    assert not resume()
    check_ring_cfg()

    # the ring ending exactly at the top is taken
    top = TOP_OF_SPACE - 66 * 16
    sc.host.append(f"RING {top:010x} 66")
    write_base(top)
    sc.write(st.REG_RING_CONS, 0)
    assert resume()
    sc.host.append("RINGGO")
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_RING_PROD, report_length(occ))
    sc.read(st.REG_IRQ_STATUS, st.IRQ_REPORT, 0xFF & ~st.IRQ_RING_FULL)
    for _ in range(4):
        sc.send_occasion(good("at_top"))
    return 0


def scenario_dup_tag(sc, case):
    """Pushes whose TAG equals a descriptor not yet reported, rejected with TAG."""
    sc.setup(ring_size=66)
    base = dict(streams=2, symbols=2, roots=[11], ncs=17, shifts=8)

    def push(name, tag, reason, spec=None, **kw):
        spec = dict(spec or base)
        spec.update(kw)
        desc = build_desc(sc, spec, tag)
        occ = sc.push(name, desc, random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=reason)
        if reason:
            sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT, st.IRQ_PUSH_REJECT)
            sc.write(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
        return occ

    # descriptors waiting for their packets
    first = push("first", 0x21, 0)
    second = push("second", 0x22, 0)
    push("same_as_first", 0x21, REJECT_TAG)
    push("same_as_second", 0x22, REJECT_TAG)
    push("kbar_before_tag", 0x22, 3, kbar=6)
    sc.read(st.REG_STATUS, 2 << 4, STATUS_QUEUE_COUNT)

    # the packet of the first is open
    beats = sc.beats_of(first, "natural")
    sc.send(beats[:40])
    key = hold_source(sc, 1)
    sc.wait_source(1)
    push("same_as_open", 0x21, REJECT_TAG)
    sc.host.append(f"SIGNAL {key}")
    sc.send(beats[40:])
    sc.send_occasion(second)
    sc.wait_reports(len(sc.block.entries))
    sc.read(st.REG_STATUS, 0, STATUS_QUEUE_COUNT)

    # a tag free again once its report is committed
    again = push("first_again", 0x21, 0)
    sc.send_occasion(again)
    sc.wait_reports(len(sc.block.entries))

    # ring full: one report in the writer, the next finished behind it
    sc.host.append("STALL 1")
    filler = push("filler", 0x30, 0, FULL_REPORT)
    sc.send_occasion(filler)
    sc.wait_reports(len(sc.block.entries))
    held = push("held", 0x31, 0, SHORT_REPORT)
    sc.send_occasion(held)
    sc.poll(st.REG_STATUS, st.STATUS_RING_FULL, st.STATUS_RING_FULL)
    sc.read(st.REG_STATUS, STATUS_WRITER_BUSY, STATUS_WRITER_BUSY)
    push("same_as_writer", 0x31, REJECT_TAG)
    behind = push("behind", 0x32, 0)
    sc.send_occasion(behind)
    sc.source_mark(2)
    sc.wait_source(2)
    push("same_as_behind", 0x32, REJECT_TAG)
    push("same_as_writer_again", 0x31, REJECT_TAG, SHORT_REPORT)
    filler_again = push("filler_again", 0x30, 0)
    sc.host.append("STALL 0")
    sc.wait_reports(len(sc.block.entries) - 1)
    held_again = push("held_again", 0x31, 0, SHORT_REPORT)
    push("same_as_held_again", 0x31, REJECT_TAG)
    sc.send_occasion(filler_again)
    sc.send_occasion(held_again)
    return 0


def scenario_half_release(sc, case):
    """Back-to-back occasions while earlier reports wait for a slow consumer."""
    sc.setup(ring_size=66)
    sc.host.append(f"CONSDELAY {case['consumer_delay']}")
    tags = Tags(0x90)
    spec = dict(streams=2, symbols=2, roots=[11, 12], ncs=13, shifts=10, preambles=20,
                threshold=0)
    occs = []
    for _ in range(case["occasions"]):
        desc = build_desc(sc, spec, tags.next())
        occs.append(sc.push("behind_ring", desc, random_signal(sc.rng, desc, 10.0, ues=1),
                            expect_reason=0))
    for occ in occs:
        sc.send(sc.beats_of(occ, "natural"), gap_max=0)
    return 0


def rank_deficient(sc, tag):
    """Descriptor and rows whose first Cholesky attempt fails and whose retry passes."""
    for _ in range(200):
        desc = build_desc(sc, dict(streams="full", symbols=2, roots=[29], ncs=17, shifts=8,
                                   load=0, retry_load=4096), tag)
        sig = Signal(ues=[Ue(0, 2, 3.0, -6.0)], interferers=[Interferer(10.0)],
                     noise_rms=2.0 ** 11, copy_stream=0)
        rows = st.make_rows(sc.rng, desc, sig)
        flags = lm.process_packet(desc, rows).flags & (lm.FLAG_RETRY | lm.FLAG_FALLBACK)
        if flags == lm.FLAG_RETRY:
            return desc, rows
    raise RuntimeError("no stimulus gives a Cholesky retry")


def scenario_abort_full(sc, case):
    """Abort of an occasion held behind a full ring, the next ones arriving."""
    sc.setup(ring_size=66)
    tags = Tags(0xA0)
    mid = dict(streams="full", symbols=4, roots=[3], ncs=17, shifts=8)
    mark = 0

    def push(name, spec, **kw):
        desc = build_desc(sc, dict(spec, **kw), tags.next())
        return sc.push(name, desc, random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)

    def fill_ring():
        """A committed report of 65 records, then one report waiting in the writer."""
        sc.wait_reports(len(sc.block.entries))
        sc.host.append("STALL 1")
        filler = push("filler", FULL_REPORT)
        sc.send_occasion(filler)
        sc.wait_reports(len(sc.block.entries))
        held = push("held", SHORT_REPORT)
        sc.send_occasion(held)
        return held

    def abort_and_drain(target):
        sc.block.mark_started(sc.block.entries.index(target.entry))
        sc.abort(target.desc.tag)
        sc.wait(200)
        sc.read(st.REG_IRQ_STATUS, 0, st.IRQ_ABORT_MISS)
        sc.host.append("STALL 0")
        sc.wait_reports(len(sc.block.entries))
        sc.write(st.REG_IRQ_STATUS, 0xFF)

    # after the target's last correlator read, its half taken by a later packet
    held = fill_ring()
    target = push("target", mid)
    following = push("following", mid)
    after = push("after", SHORT_REPORT)
    sc.send_occasion(target)
    sc.source_mark(mark)
    beats = sc.beats_of(following, "natural")
    sc.send(beats[:len(beats) // 2])
    sc.source_mark(mark + 1)
    sc.send(beats[len(beats) // 2:])
    beats = sc.beats_of(after, "natural")
    sc.send(beats[:len(beats) // 2])
    sc.source_mark(mark + 2)
    sc.send(beats[len(beats) // 2:])
    sc.poll(st.REG_STATUS, st.STATUS_RING_FULL, st.STATUS_RING_FULL)
    sc.wait_source(mark)
    limit = 2 * phase_cycles(sc, target.desc) + 2000
    sc.host.append(f"WAITSRCT {mark + 1} {limit}")
    sc.host.append(f"WAITSRCT {mark + 2} {limit}")
    abort_and_drain(target)
    sc.read(st.REG_STATUS, 0, st.STATUS_RING_FULL)

    # the same abort in the Cholesky retry
    mark += 3
    held = fill_ring()
    desc, rows = rank_deficient(sc, tags.value)
    tags.next()
    target = sc.push("retry_target", desc, rows=rows, expect_reason=0)
    following = push("following", mid)
    key = hold_source(sc, mark)
    sc.send_occasion(target)
    sc.send_occasion(following)
    sc.poll(st.REG_STATUS, st.STATUS_RING_FULL, st.STATUS_RING_FULL)
    sc.wait_source(mark)
    sc.host.append(f"SIGNAL {key}")
    sc.host.append("WAITCHOL")
    sc.wait(CHOL_CYCLES[desc.streams] * 7 // 10)
    abort_and_drain(target)
    return 0


def corrupt(sc, kind, beats, row_beats):
    """Apply one malformed-stream case to the beats of a packet."""
    row = row_beats
    if kind == "row_length":
        del beats[row // 2:row]
    elif kind == "tlast_inside":
        del beats[row + row // 2:]
        beats[-1][2] = 1
    elif kind == "range":
        for beat in beats[row:2 * row]:
            beat[1] = (beat[1] & ~0xF0) | (0xF << 4)
    elif kind == "duplicate":
        beats[row:row] = [list(x) for x in beats[:row]]
    elif kind == "missing":
        del beats[row:2 * row]
    elif kind == "overrun":
        beats[-1][2] = 0
        extra = [list(x) for x in beats[:row]]
        extra[-1][2] = 1
        beats.extend(extra)
    elif kind == "truncated":
        del beats[len(beats) // 2:]
        beats[-1][2] = 0
    # a cut that takes the last row of a short packet must not leave it open
    if kind != "truncated":
        beats[-1][2] = 1
    return beats


def scenario_mixed(sc, case):
    """Good and malformed occasions back to back, reports checked in order."""
    sc.setup(ring_size=1024)
    tags = Tags(0x80)
    rng = sc.rng
    kinds = case["kinds"]
    truncated = []
    for i in range(case["occasions"]):
        if i >= 12:
            sc.wait_reports(len(sc.block.entries) - 12)
        spec = dict(streams=int(rng.choice([1, 2, 4])), symbols=int(rng.choice([2, 4])),
                    roots=[int(rng.integers(1, 139))], ncs=17, shifts=8)
        if rng.random() < 0.2:
            spec.update(streams="full", symbols=12, roots=[int(u) for u in rng.integers(1, 139, 4)])
        if rng.random() < 0.2:
            spec["timeout"] = 400
        desc = build_desc(sc, spec, tags.next())
        if sc.num_streams < desc.streams:
            desc.streams_log2 = sc.num_streams.bit_length() - 1
        occ = sc.push("mixed", desc, random_signal(rng, desc, 10.0), expect_reason=0)
        kind = str(rng.choice(kinds))
        if kind == "stray":
            stray = lm.Descriptor(**{**desc.__dict__, "tag": 0xFE})
            sc.send(sc.beats_of(st.Occasion("stray", stray, occ.rows), "natural"))
            kind = "good"
        if kind == "timeout" and desc.timeout:
            beats = sc.beats_of(occ, "random")
            sc.send(beats[:len(beats) // 3], gap_max=0)
            sc.source_gap(3 * desc.timeout)
            sc.send(beats[len(beats) // 3:], gap_max=0)
        elif kind in ("good", "timeout"):
            sc.send_occasion(occ)
        else:
            beats = corrupt(sc, kind, sc.beats_of(occ, "random"), desc.row_beats)
            sc.send(beats)
            if kind == "truncated":
                truncated.append(occ.entry)

    # A truncated packet waits for the next tag while the host may be held
    # behind earlier reports, so its timeout can end it first
    for entry in truncated:
        if entry.result is not None and entry.result.status == lm.STATUS_TRUNCATED:
            timed_out = lm.Result(status=lm.STATUS_TIMEOUT, sat_beats=entry.result.sat_beats)
            sc.alternatives[id(entry)] = lm.report_records(timed_out, entry.desc.tag, entry.seq)
    if sc.block.packet is not None and not sc.block.packet["dropped"]:
        sc.source_gap(sc.block.packet["entry"].desc.timeout + 100)
    return 0


def scenario_regs(sc, case):
    """Register map, access rules and reset values."""
    reset_values = [(st.REG_ID, st.ID_VALUE), (st.REG_CAPS, st.caps_value(sc.num_streams)),
                    (st.REG_CTRL, 0), (st.REG_STATUS, 1), (st.REG_IRQ_STATUS, 0),
                    (st.REG_IRQ_ENABLE, 0), (st.REG_PUSH_RESULT, 0), (st.REG_DESC0, 0),
                    (st.REG_DESC0 + 4, 0), (st.REG_DESC0 + 8, 0), (st.REG_DESC0 + 12, 0),
                    (st.REG_CFG, 0), (st.REG_TIMEOUT, 0), (st.REG_RING_BASE_LO, 0),
                    (st.REG_RING_BASE_HI, 0), (st.REG_RING_SIZE, 0), (st.REG_RING_PROD, 0),
                    (st.REG_RING_CONS, 0), (st.REG_DISCARDS, 0), (st.REG_WADDR, 0),
                    (st.REG_WSTATUS, 0), (st.REG_WWRITTEN, 0), (st.REG_WWRITTEN + 12, 0)]
    for addr, value in reset_values:
        sc.read(addr, value)
    # a weight read returns zero after reset and moves WADDR on
    sc.weight_read(st.REG_WDATA)
    sc.read(st.REG_WADDR, sc.block.weights.waddr)

    # unmapped, unaligned and read-only
    for addr in (0x038, 0x054, 0x05C, 0x064, 0x0B4, 0x0D0, 0x0FC, 0x200, 0xFFC):
        sc.read_error(addr)
        sc.write(addr, 0xFFFFFFFF, error=True)
    for addr in (0x001, 0x002, 0x023, 0x101):
        sc.read_error(addr)
        sc.write(addr, 0, error=True)
    for addr in (st.REG_ID, st.REG_CAPS, st.REG_STATUS, st.REG_PUSH_RESULT, st.REG_RING_PROD,
                 st.REG_DISCARDS, st.REG_GATED, st.REG_GATED + 40, st.REG_GATED + 48,
                 st.REG_WSTATUS, st.REG_WWRITTEN, st.REG_WWRITTEN + 12):
        sc.write(addr, 0xFFFFFFFF, error=True)
    sc.read(st.REG_ID, st.ID_VALUE)
    sc.read(st.REG_RING_PROD, 0)

    # ring enable refused with the reset size of zero
    sc.write(st.REG_CTRL, 3)
    sc.read(st.REG_CTRL, 1)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_RING_CFG)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_RING_CFG)
    sc.write(st.REG_CTRL, 0)

    # writable fields and reserved bits
    top_bits = (1 << (40 - 32)) - 1
    fields = [(st.REG_DESC0, 0xFFFFFFFF), (st.REG_DESC0 + 4, 0x7FFFFFFF),
              (st.REG_DESC0 + 8, 0x00FFFFFF), (st.REG_DESC0 + 12, 0x7FFF7FFF),
              (st.REG_CFG, 0x1), (st.REG_TIMEOUT, 0xFFFFF), (st.REG_RING_BASE_LO, 0xFFFFFFF0),
              (st.REG_RING_BASE_HI, top_bits), (st.REG_IRQ_ENABLE, 0xFF)]
    for addr, mask in fields:
        sc.write(addr, 0xFFFFFFFF)
        sc.read(addr, mask)
        sc.write(addr, 0)
        sc.read(addr, 0)

    # a ring size of zero is refused once written
    sc.write(st.REG_RING_SIZE, 0xFFFFFFFF)
    sc.read(st.REG_RING_SIZE, 0xFFFFF)
    sc.write(st.REG_RING_SIZE, 0)
    sc.read(st.REG_RING_SIZE, 0xFFFFF)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_RING_CFG)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_RING_CFG)

    # byte strobes
    sc.write(st.REG_DESC0 + 4, 0x12345678)
    sc.write_strobed(st.REG_DESC0 + 4, 0xaabbccdd, 5)
    sc.read(st.REG_DESC0 + 4, 0x12bb56dd & 0x7FFFFFFF)
    sc.write_strobed(st.REG_DESC0 + 4, 0, 0)
    sc.read(st.REG_DESC0 + 4, 0x12bb56dd & 0x7FFFFFFF)

    # write-only registers read zero
    sc.write(st.REG_ROOT, 5)
    sc.read(st.REG_ROOT, 0)
    sc.read(st.REG_CMD, 0)

    # size below 66 refused, ring enable refused across the top of the address space
    sc.write(st.REG_RING_SIZE, 65)
    sc.read(st.REG_RING_SIZE, 0xFFFFF)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_RING_CFG)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_RING_CFG)
    sc.read(st.REG_IRQ_STATUS, 0)
    top = (1 << 40) - 66 * 16 + 16
    sc.write(st.REG_RING_BASE_LO, top & 0xFFFFFFFF)
    sc.write(st.REG_RING_BASE_HI, top >> 32)
    sc.write(st.REG_RING_SIZE, 66)
    sc.write(st.REG_CTRL, 3)
    sc.read(st.REG_CTRL, 1)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_RING_CFG)
    sc.write(st.REG_IRQ_STATUS, 0xFF)
    top = (1 << 40) - 66 * 16
    sc.write(st.REG_RING_BASE_LO, top & 0xFFFFFFFF)
    sc.write(st.REG_RING_BASE_HI, top >> 32)
    sc.write(st.REG_CTRL, 3)
    sc.read(st.REG_CTRL, 3)
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.write(st.REG_RING_SIZE, 100, error=True)
    sc.write(st.REG_CTRL, 1)
    sc.read(st.REG_CTRL, 1)

    # push reject raises PUSH_REJECT, cleared by writing one, interrupt follows
    sc.write(st.REG_CTRL, 0)
    sc.write(st.REG_IRQ_ENABLE, st.IRQ_PUSH_REJECT)
    desc = build_desc(sc, dict(streams=1, symbols=1, roots=[3]), 0x5A)
    sc.push("disabled", desc, expect_reason=2)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_REPORT)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.read(st.REG_STATUS, 1, 0x3FF)

    # a normal occasion afterwards
    sc.setup(ring_size=66, ring_base=0x8000_1000)
    desc = build_desc(sc, dict(streams=2, symbols=2, roots=[3]), 0x5B)
    occ = sc.push("after_regs", desc, random_signal(sc.rng, desc, 10.0, ues=2), expect_reason=0)
    sc.send_occasion(occ)
    return 0


# ----------------------------------------------------------------------------
# Detection set
# ----------------------------------------------------------------------------


def detection_occasion(sc, rng, kind, tag):
    """One occasion of the documented mix."""
    spec, interferers = detection_spec(rng, sc.num_streams, kind)
    if spec["symbols"] % spec.get("ncoh", 1):
        spec["ncoh"] = 1
    desc = build_desc(sc, spec, tag)
    return desc, detection_signal(rng, desc, interferers)


DETECTION_NCS = (13, 17, 23)


def detection_spec(rng, n, kind):
    """Descriptor fields and interferers of one occasion of the mix."""
    full = "full"
    ncoh = int(rng.choice([1, 2]))
    interferers = []

    def strength():
        return float(rng.uniform(0.0, 20.0))

    if kind in ("full_rank1", "full_rank2", "full_comb", "full_clean"):
        symbols = int(rng.choice([1, 2, 2, 4]))
        spec = dict(streams=full, symbols=symbols, ncoh=min(ncoh, symbols),
                    roots=[int(u) for u in rng.choice(np.arange(1, 139), int(rng.integers(1, 3)), replace=False)],
                    ncs=int(rng.choice(DETECTION_NCS)))
        if kind == "full_rank1":
            interferers = [Interferer(strength())]
        elif kind == "full_rank2":
            interferers = [Interferer(strength()), Interferer(strength())]
        elif kind == "full_comb":
            interferers = [Interferer(strength(), comb=True)]
            if rng.random() < 0.3:
                interferers.append(Interferer(strength()))
    elif kind == "b4":
        spec = dict(streams=full, symbols=12, ncoh=1,
                    roots=[int(u) for u in rng.choice(np.arange(1, 139), 4, replace=False)],
                    ncs=8, shifts=16, preambles=64)
        interferers = [Interferer(strength()) for _ in range(int(rng.integers(1, 3)))]
    elif kind == "long_full":
        spec = dict(lra=1, streams=full, symbols=2, ncoh=int(rng.choice([1, 2])),
                    roots=[int(rng.integers(1, 839))], ncs=64, shifts=13)
        if rng.random() < 0.7:
            interferers = [Interferer(strength(), comb=bool(rng.random() < 0.3))]
    elif kind == "long_one":
        spec = dict(lra=1, streams=1, symbols=int(rng.choice([1, 2, 4])),
                    roots=[int(rng.integers(1, 839))], ncs=64, shifts=13)
    elif kind in ("interferer", "comb"):
        streams = int(rng.choice([2, max(2, n // 2)]))
        spec = dict(streams=streams, symbols=4, ncoh=int(rng.choice([1, 2, 4])),
                    roots=[int(rng.integers(1, 139))], ncs=int(rng.choice(DETECTION_NCS)))
        interferers = [Interferer(strength(), comb=kind == "comb")]
    else:
        spec = dict(streams=int(rng.choice([1, 2])), symbols=int(rng.choice([1, 2])),
                    roots=[int(rng.integers(1, 139))], ncs=int(rng.choice(DETECTION_NCS)))
    if spec.get("lra", 0) == 0:
        spec["kbar"] = int(rng.integers(0, 6))
        spec.setdefault("shifts", min(8, 139 // spec["ncs"]))
    else:
        spec["kbar"] = int(rng.integers(0, 26))
    return spec, interferers


def detection_signal(rng, desc, interferers):
    """Several fading UEs, near and far, under the given interferers.

    UE levels span about 25 dB, so the interferers, set relative to the
    strongest UE, bury the weakest UEs unless they are rejected.
    """
    count = int(rng.choice([0, 1, 2, 3, 4], p=[0.1, 0.25, 0.25, 0.2, 0.2]))
    terms = desc.streams * desc.groups
    low = -21.0 - 5.0 * math.log10(terms)
    ues = []
    for _ in range(count):
        ues.append(Ue(root_entry=int(rng.integers(0, len(desc.roots))),
                      shift=int(rng.integers(0, desc.shifts)),
                      delay=float(rng.uniform(0, max(1.0, desc.ncs_eff - 1.0))),
                      snr_db=float(rng.uniform(low, -4.0)),
                      taps=int(rng.integers(1, 3))))
    return Signal(ues=ues, interferers=interferers, noise_rms=2.0 ** float(rng.uniform(9, 14)),
                  mantissa_bits=int(rng.choice([9, 12, 14, 16])))


def detection_truth(kind, desc, sig):
    """Transmitted preambles and interferers, for the detection rates."""
    ues = [dict(preamble=u.root_entry * desc.shifts + u.shift, delay=u.delay, snr_db=u.snr_db)
           for u in sig.ues if u.root_entry * desc.shifts + u.shift < desc.preambles]
    intfs = [dict(inr_db=i.inr_db, comb=i.comb) for i in sig.interferers]
    return dict(kind=kind, streams=desc.streams, ues=ues, interferers=intfs)


# ----------------------------------------------------------------------------
# Descriptor and data sweep
# ----------------------------------------------------------------------------

SWEEP_DATA = {"signal": 4, "near_far": 1, "full_scale": 1, "minimum": 1, "zero": 1,
              "exponent_extremes": 1, "rank_deficient": 2, "identity": 1, "guard_full": 1,
              "guard_exponent": 1, "sparse": 1, "strong": 1, "stream_scales": 1}
SWEEP_MAX_CYCLES = 300_000


def sweep_pick(rng, corners, low, high, chance=0.5):
    """A corner value or a value drawn uniformly from low to high."""
    corners = [c for c in corners if low <= c <= high]
    if corners and rng.random() < chance:
        return int(rng.choice(corners))
    return int(rng.integers(low, high + 1))


def sweep_symbol_limit(sc, lra, streams):
    """Most symbols whose rows fit one buffer half."""
    symbols = 12
    while -(-symbols * streams // sc.num_streams) * lm.ROW_BEATS[lra] > lm.BANK_WORDS:
        symbols -= 1
    return symbols


def sweep_desc(sc, rng, tag, case):
    """Random descriptor that every push check accepts, drawn towards field limits."""
    lra = int(rng.random() < case.get("lra839", 0.3))
    length = lm.LRA_LENGTH[lra]
    top = sc.num_streams.bit_length() - 1
    log2 = sweep_pick(rng, [0, 1, top], 0, top, 0.7)
    limit = sweep_symbol_limit(sc, lra, 1 << log2)
    symbols = sweep_pick(rng, [1, limit], 1, limit, 0.5)
    ncoh = int(rng.choice([d for d in range(1, symbols + 1) if symbols % d == 0]))

    # roots, duplicates allowed, ends of the root range
    count = sweep_pick(rng, [1, 2, 63, 64], 1, case.get("roots", 64), 0.6)
    roots = [int(u) for u in rng.integers(1, length, count)]
    if rng.random() < 0.3:
        roots[0] = 1
        roots[-1] = length - 1

    # cyclic shifts
    mode = str(rng.choice(["zero", "lra", "one", "random", "random", "wide"]))
    if mode == "zero":
        ncs = 0
    elif mode == "lra":
        ncs = length
    elif mode == "one":
        ncs = 1
    elif mode == "wide":
        ncs = int(rng.integers(length // 2, length))
    else:
        ncs = int(2.0 ** rng.uniform(0.0, math.log2(length)))
    most = min(127, length // (ncs or length))
    shifts = sweep_pick(rng, [1, most], 1, most, 0.5)
    most = min(64, count * shifts)
    preambles = sweep_pick(rng, [1, most], 1, most, 0.6)

    load, retry = [(0, 0), (0, 4096), (16384, 0), (64, 2048), (0, 16384),
                   (0, int(rng.integers(1, 9)))][int(rng.integers(0, 6))]
    if rng.random() < 0.3:
        load = int(rng.integers(0, 16385))
        retry = int(rng.integers(0, 16385 - load))
    desc = lm.Descriptor(tag=tag, lra=lra, kbar=sweep_pick(rng, [0, 5 if lra == 0 else 25], 0,
                                                            5 if lra == 0 else 25, 0.6),
                         streams_log2=log2, symbols=symbols, ncoh=ncoh,
                         groups=symbols // ncoh, roots=roots, ncs=ncs, shifts=shifts,
                         preambles=preambles, window=sweep_pick(rng, [0, 15], 0, 15, 0.4),
                         load=load, retry_load=retry, bypass=int(rng.random() < 0.1),
                         timeout=int(rng.choice([4096, 4096, 0, 0xFFFFF])))
    desc.threshold = int(rng.choice([0, 0xFFFF, threshold_for(desc), threshold_for(desc),
                                     int(rng.integers(0, 0x10000)), int(rng.integers(0, 1024))]))
    return desc


def sweep_identity(rng, desc):
    """Streams on disjoint subcarriers of equal power, so the covariance is diagonal."""
    n = desc.streams
    row = desc.row_beats * 4
    used = n * (desc.length // n)
    level = int(rng.choice([1, 100, 4096, 16383]))

    # Powers of two give a diagonal of exactly 8192 after normalization, so
    # that the reciprocal rounds up to 65536 and takes the exponent increment
    if rng.random() < 0.5:
        used = n * (1 << ((desc.length // n).bit_length() - 1))
        level = 1 << int(rng.integers(0, 14))
    mant = np.zeros((n, desc.symbols, row, 2), dtype=np.int64)
    for k in range(used):
        a = k % n
        part = rng.integers(0, 2, size=desc.symbols)
        sign = rng.choice([-1, 1], size=desc.symbols)
        mant[a, :, desc.kbar + k, 0] = np.where(part == 0, sign * level, 0)
        mant[a, :, desc.kbar + k, 1] = np.where(part == 1, sign * level, 0)
    exps = np.full((n, desc.symbols, row // 12), int(rng.integers(0, 16)), dtype=np.int64)
    return st.pack_rows(desc, mant, exps)


def sweep_rows(sc, rng, desc, kind):
    """Beats of one occasion for a data kind; None when the kind does not apply."""
    n = desc.streams
    row = desc.row_beats * 4
    shape = (n, desc.symbols, row, 2)
    blocks = (n, desc.symbols, row // 12)
    band = "band" if desc.cov_src else "random"
    if kind == "signal":
        intf = [None, 10.0, 20.0, 30.0][int(rng.integers(0, 4))]
        sig = random_signal(rng, desc, intf, comb=bool(rng.random() < 0.3), guard=band)
        return st.make_rows(rng, desc, sig)
    if kind == "near_far":
        sig = random_signal(rng, desc, 40.0, ues=2)
        sig.noise_rms = 2.0 ** float(rng.uniform(16, 25))
        sig.mantissa_bits = 16
        return st.make_rows(rng, desc, sig)
    if kind == "full_scale":
        mant = np.where(rng.integers(0, 2, size=shape) == 1, 32767, -32768)
        return st.pack_rows(desc, mant, np.full(blocks, 15))
    if kind == "minimum":
        mant = rng.integers(-1, 2, size=shape)
        return st.pack_rows(desc, mant, np.zeros(blocks, dtype=np.int64))
    if kind == "zero":
        return st.pack_rows(desc, np.zeros(shape, dtype=np.int64), rng.integers(0, 16, blocks))
    if kind == "exponent_extremes":
        mant = rng.integers(-32768, 32768, size=shape)
        if rng.random() < 0.5:
            mant >>= int(rng.integers(1, 15))
        return st.pack_rows(desc, mant, 15 * rng.integers(0, 2, size=blocks))
    if kind == "rank_deficient":
        if n < 2:
            return None
        sig = Signal(ues=[Ue(int(rng.integers(0, len(desc.roots))), 0, 3.0, -6.0)],
                     interferers=[Interferer(10.0)], noise_rms=2.0 ** float(rng.uniform(8, 14)),
                     copy_stream=int(rng.integers(0, n - 1)), guard=band)
        return st.make_rows(rng, desc, sig)
    if kind == "identity":
        return sweep_identity(rng, desc)
    if kind == "stream_scales":
        # every stream at its own exponent, so rows and words differ widely in scale
        mant = rng.integers(-32768, 32768, size=shape) >> int(rng.integers(0, 8))
        base = rng.integers(0, 16, size=n)
        exps = np.clip(base[:, None, None] - rng.integers(0, 3, size=blocks), 0, 15)
        return st.pack_rows(desc, mant, exps)
    if kind == "beat_exponents":
        # an exponent per beat rather than per resource block, outside the mix by default
        mant = rng.integers(-32768, 32768, size=shape) >> int(rng.integers(0, 4))
        rows = st.pack_rows(desc, mant, np.zeros(blocks, dtype=np.int64))
        for key, beats in rows.items():
            rows[key] = [(data, int(rng.integers(0, 16))) for data, _ in beats]
        return rows
    if kind == "sparse":
        # a few nonzero parts, down to a single one of magnitude one
        mant = np.zeros(shape, dtype=np.int64)
        lanes = desc.kbar + rng.integers(0, desc.length, size=int(rng.integers(1, 4)))
        for k in lanes:
            a = int(rng.integers(0, n))
            s = int(rng.integers(0, desc.symbols))
            mant[a, s, k, int(rng.integers(0, 2))] = int(rng.choice([-1, 1, 16383, -16384]))
        return st.pack_rows(desc, mant, rng.integers(0, 2, size=blocks))
    if kind == "strong":
        sig = random_signal(rng, desc, None, ues=int(rng.integers(1, 4)))
        for ue in sig.ues:
            ue.snr_db = float(rng.uniform(10.0, 40.0))
        sig.noise_rms = 2.0 ** float(rng.uniform(4, 12))
        sig.mantissa_bits = 16
        return st.make_rows(rng, desc, sig)
    if kind == "guard_exponent":
        # resource blocks without a sequence subcarrier at exponent 15 and full scale
        mant = rng.integers(-16384, 16384, size=shape)
        exps = rng.integers(0, 3, size=blocks)
        first = desc.kbar // 12
        last = (desc.kbar + desc.length - 1) // 12
        guard = np.ones(row // 12, dtype=bool)
        guard[first:last + 1] = False
        exps[:, :, guard] = 15
        full = np.where(rng.integers(0, 2, size=shape) == 1, 32767, -32768)
        lanes = np.repeat(guard, 12)
        mant[:, :, lanes, :] = full[:, :, lanes, :]
        return st.pack_rows(desc, mant, exps)
    sig = random_signal(rng, desc, None, ues=1)
    sig.guard = "full"
    return st.make_rows(rng, desc, sig)


def sweep_threshold_edge(rng, desc, rows):
    """Threshold at the decision edge of one zone, T x S within S of P x n_out x 256."""
    probe = lm.Descriptor(**{**desc.__dict__, "threshold": 0})
    zones = lm.process_packet(probe, rows).detections
    if not zones:
        return
    d = zones[int(rng.integers(0, len(zones)))]
    if d.noise == 0:
        return
    edge = d.peak * d.n_out * 256 // d.noise
    threshold = edge + int(rng.integers(0, 2))
    if threshold <= 0xFFFF:
        desc.threshold = threshold


def sweep_reject(sc, rng, tag, case, last_tag):
    """Push a descriptor with one field just past its limit, reason from the model."""
    for _ in range(100):
        desc, roots_field, field = sweep_mutation(sc, rng, tag, case, last_tag)
        nroots = len(desc.roots) if roots_field is None else roots_field
        if lm.push_check(desc, sc.num_streams, 0, 1, None, nroots, sc.block.queued_tags()):
            break
    occ = sc.push(f"reject_{field}", desc, roots_field=roots_field)
    assert occ.entry is None, f"mutated {field} accepted"
    return desc


def sweep_stale_roots(sc, desc, rejected):
    """Take the leading roots written for a rejected push, write only the rest."""
    keep = 0
    while keep < min(len(desc.roots), len(rejected.roots)) and sc.root_written[keep] \
            and 0 < rejected.roots[keep] < desc.length:
        keep += 1
    desc.roots[:keep] = rejected.roots[:keep]
    for i in range(keep, len(desc.roots)):
        sc.write(st.REG_ROOT + 4 * i, desc.roots[i])
        sc.root_written[i] = True


def sweep_mutation(sc, rng, tag, case, last_tag):
    """Valid descriptor with one field moved just past the limit the push checks allow."""
    desc = sweep_desc(sc, rng, tag, case)
    length = desc.length
    roots_field = None
    field = str(rng.choice(["kbar", "streams", "symbols", "ncoh", "fit", "roots", "root_u",
                            "ncs", "shifts", "preambles", "load", "retry_load", "tag"]))
    if field == "kbar":
        desc.kbar = int(rng.integers(6 if desc.lra == 0 else 26, 32))
    elif field == "streams":
        desc.streams_log2 = int(rng.integers(sc.num_streams.bit_length(), 8))
    elif field == "symbols":
        desc.symbols = int(rng.choice([0, 13, 14, 15]))
        desc.ncoh, desc.groups = 1, desc.symbols
    elif field == "ncoh":
        desc.ncoh = int(rng.integers(0, 13))
        desc.groups = int(rng.integers(0, 16))
    elif field == "fit":
        desc.lra = 1
        desc.kbar = min(desc.kbar, 25)
        desc.roots = [int(u) for u in rng.integers(1, 839, len(desc.roots))]
        desc.streams_log2 = sc.num_streams.bit_length() - 1 - int(rng.integers(0, 3))
        desc.symbols = sweep_symbol_limit(sc, 1, desc.streams) + 1
        desc.ncoh, desc.groups = 1, desc.symbols
    elif field == "roots":
        roots_field = int(rng.integers(65, 128))
    elif field == "root_u":
        desc.roots[int(rng.integers(0, len(desc.roots)))] = int(rng.integers(length, 1024))
    elif field == "ncs":
        desc.ncs = int(rng.integers(length + 1, 1024))
    elif field == "shifts":
        desc.ncs = max(desc.ncs, 2 if desc.lra == 0 else 7)
        desc.shifts = length // desc.ncs_eff + 1
    elif field == "preambles":
        desc.preambles = min(127, min(64, len(desc.roots) * desc.shifts) + 1)
    elif field == "load":
        desc.load = int(rng.integers(16385, 32768))
    elif field == "retry_load":
        desc.retry_load = 16385 - desc.load + int(rng.integers(0, 16))
    else:
        desc.tag = last_tag
    return desc, roots_field, field


def scenario_sweep(sc, case):
    """Random descriptors at their field limits under corner data, checked report by report."""
    sc.setup(ring_base=case.get("ring_base", 0x8000_0000), ring_size=case.get("ring_size", 2048))
    rng = sc.rng
    tags = Tags(int(rng.integers(1, 256)))
    weights = case.get("data", SWEEP_DATA)
    kinds = [k for k, w in weights.items() for _ in range(w)]
    limit = case.get("max_cycles", SWEEP_MAX_CYCLES)
    depth = case.get("depth", 12)
    log = []
    for i in range(case["occasions"]):
        if i >= depth:
            sc.wait_reports(len(sc.block.entries) - depth)
        if case.get("drain") and rng.random() < case["drain"]:
            sc.wait_reports(len(sc.block.entries))
            sc.wait(int(rng.integers(1, 400)))
        rejected = None
        if i and case.get("rejects") and rng.random() < case["rejects"]:
            rejected = sweep_reject(sc, rng, tags.value, case, sc.block.entries[-1].desc.tag)
        for _ in range(100):
            desc = sweep_desc(sc, rng, tags.value, case)
            if phase_cycles(sc, desc) <= limit:
                break
        if case.get("free") and rng.random() < case["free"]:
            desc.cov_src = 1
            if lm.FREE_BINS[desc.lra] * desc.symbols < 2 * desc.streams:
                desc.cov_src = 0
        stale = rejected is not None and case.get("stale_roots") \
            and rng.random() < case["stale_roots"]
        if stale:
            sweep_stale_roots(sc, desc, rejected)
        kind = str(rng.choice(kinds))
        rows = sweep_rows(sc, rng, desc, kind)
        if rows is None:
            kind = "signal"
            rows = sweep_rows(sc, rng, desc, kind)
        if rng.random() < case.get("edge", 0.3):
            sweep_threshold_edge(rng, desc, rows)
        tags.next()
        occ = sc.push(kind, desc, rows=rows, expect_reason=0, write_roots=not stale)
        order = str(rng.choice(["random", "natural"]))
        gap_max = int(rng.choice([0, 3]))
        beats = sc.beats_of(occ, order)
        if case.get("long_gaps") and rng.random() < case["long_gaps"]:
            # idle inside the packet, well below the timeout
            cut = int(rng.integers(1, len(beats)))
            longest = desc.timeout // 2 if desc.timeout else 3000
            sc.send(beats[:cut], gap_max)
            sc.source_gap(int(rng.integers(16, min(longest, 3000))))
            beats = beats[cut:]
        sc.send(beats, gap_max)
        res = occ.entry.result
        log.append(dict(index=i, kind=kind, desc={k: v for k, v in desc.__dict__.items()},
                        flags=res.flags, cov_exp=res.cov_exp, f_max=res.f_max,
                        detections=len(res.detections), cycles=phase_cycles(sc, desc)))
    sc.outputs["sweep.json"] = log
    return 0


# ----------------------------------------------------------------------------
# Control soak
# ----------------------------------------------------------------------------

CONTROL_EPISODES = ("traffic", "abort_waiting", "abort_open", "abort_race", "blocked",
                    "bus_error_partial", "queue_full", "ring_geometry", "reset_open",
                    "reset_random")
CONTROL_FAULTS = ("row_length", "tlast_inside", "range", "duplicate", "missing", "overrun",
                  "truncated", "lost_tlast", "timeout", "stray", "swap")
STRAY_TAG = 0
PAGE = 0x1000
CONTROL_MASK = (st.IRQ_REPORT | st.IRQ_OCC_ERROR | st.IRQ_DISCARD | st.IRQ_PUSH_REJECT
                | st.IRQ_ABORT_MISS | st.IRQ_BUS_ERROR | st.IRQ_RING_CFG)


class Control:
    """Random episodes of pushes, refusals, aborts, faults, bus errors and resets.

    Every episode starts and ends with the block drained, so that the model
    knows which reports are committed whenever an abort or a push check
    depends on it. An abort that can race the start of its target's report is
    given the processed report as the alternative.
    """

    def __init__(self, sc, case):
        self.sc = sc
        self.rng = sc.rng
        self.case = case
        self.tags = Tags(1)
        self.mark = 0
        self.irq = 0
        self.irq_unsure = 0
        self.lra839 = case.get("lra839", 0.05)

    # shapes and pushes

    def shape(self, big=False, length=None):
        rng = self.rng
        n = self.sc.num_streams
        if big:
            spec = dict(streams="full", symbols=int(rng.choice([4, 8, 12])),
                        roots=[int(u) for u in rng.integers(1, 139, int(rng.integers(2, 6)))],
                        ncs=17, shifts=8)
        elif rng.random() < self.lra839:
            spec = dict(lra=1, kbar=int(rng.integers(0, 26)), streams=1,
                        symbols=int(rng.choice([1, 2])), roots=[int(rng.integers(1, 839))],
                        ncs=64, shifts=13)
        else:
            spec = dict(streams=int(rng.choice([s for s in (1, 2, 4) if s <= n])),
                        symbols=int(rng.choice([1, 2, 4])), kbar=int(rng.integers(0, 6)),
                        roots=[int(u) for u in rng.integers(1, 139, int(rng.integers(1, 3)))],
                        ncs=int(rng.choice([13, 17, 23])))
            spec["shifts"] = 139 // spec["ncs"] if rng.random() < 0.5 else 4
        if length is not None:
            # every zone detected, so the report has exactly length records
            spec.update(threshold=0, window=0)
            spec["preambles"] = length - 1
            while len(spec["roots"]) * spec["shifts"] < length - 1:
                spec["roots"].append(int(rng.integers(1, 139 if spec.get("lra", 0) == 0 else 839)))
        elif rng.random() < 0.3:
            spec.update(threshold=0, window=int(rng.integers(0, 3)))
        return spec

    def push(self, spec=None, name="control", tag=None, **kw):
        sc = self.sc
        spec = dict(spec or self.shape(), **kw)
        desc = build_desc(sc, spec, self.tags.next() if tag is None else tag)
        occ = sc.push(name, desc, random_signal(self.rng, desc, float(self.rng.uniform(0, 20))),
                      expect_reason=0)
        return occ

    def refuse(self, reason=None, tag=None):
        """A push refused for one reason, the model deciding the expected result."""
        sc = self.sc
        n = sc.num_streams
        choices = [3, 4, 5, 6, 7, 8, 9, 10]
        reason = reason or int(self.rng.choice(choices))
        base = dict(streams=1, symbols=1, roots=[int(self.rng.integers(1, 139))], ncs=17, shifts=8)
        bad = {3: dict(kbar=6), 4: dict(streams=2 * n), 5: dict(symbols=4, ncoh=3, groups=1),
               6: dict(lra=1, kbar=0, symbols=4, ncs=26, shifts=8, roots=[11], streams="full"),
               7: dict(roots=[11, 139]), 8: dict(ncs=20, shifts=7), 9: dict(preambles=9),
               10: dict(load=16000, retry_load=385)}.get(reason, {})
        if reason == 6 and n == 4:
            bad = dict(lra=1, kbar=0, symbols=8, ncs=26, shifts=8, roots=[11], streams="full")
        spec = dict(base, **bad)
        desc = build_desc(sc, spec, self.tags.next() if tag is None else tag)
        if reason == 2:
            sc.write_global(st.GLOBAL_CTRL, 0)
        occ = sc.push(f"refused_{lm.REJECT_NAMES[reason]}", desc)
        got = occ.entry is None
        if reason == 2:
            sc.write_global(st.GLOBAL_CTRL, 1)
        if got:
            self.irq |= st.IRQ_PUSH_REJECT
        return occ

    # synchronization

    def drain(self, check=True):
        sc = self.sc
        packet = sc.block.packet
        assert packet is None or packet["dropped"], "episode ends with a packet open"
        sc.wait_reports(len(sc.block.entries))
        if not check:
            return
        sc.poll(st.REG_STATUS, st.STATUS_IDLE, st.STATUS_IDLE)
        sc.read(st.REG_DISCARDS, sc.block.discards)
        recent = sc.block.entries[self.reported_before:]
        if recent:
            self.irq |= st.IRQ_REPORT
        if any(e.result.status != lm.STATUS_OK for e in recent):
            self.irq |= st.IRQ_OCC_ERROR
        if sc.block.discards != self.discards_before:
            self.irq |= st.IRQ_DISCARD
        mask = CONTROL_MASK & ~self.irq_unsure
        sc.read(st.REG_IRQ_STATUS, self.irq & mask, mask)
        sc.write(st.REG_IRQ_STATUS, 0xFF)
        self.irq = 0
        self.irq_unsure = 0
        self.clear_counts()

    def clear_counts(self):
        """Forget the reports of the episode for the interrupt bits of the next one."""
        self.reported_before = len(self.sc.block.entries)
        self.discards_before = self.sc.block.discards

    def next_mark(self):
        self.mark += 1
        return self.mark

    # faults

    def send(self, occ, fault="good"):
        """Send an occasion's packet, malformed by fault; return False when it stays open."""
        sc = self.sc
        desc = occ.desc
        beats = sc.beats_of(occ, str(self.rng.choice(["natural", "random"])))
        gap = int(self.rng.choice([0, 0, 3, 12]))
        if fault == "good":
            sc.send(beats, gap_max=gap)
        elif fault == "stray":
            stray = lm.Descriptor(**{**desc.__dict__, "tag": STRAY_TAG})
            sc.send(sc.beats_of(st.Occasion("stray", stray, occ.rows), "natural"), gap_max=gap)
            sc.send(beats, gap_max=gap)
        elif fault == "timeout":
            cut = int(self.rng.integers(1, len(beats)))
            sc.send(beats[:cut], gap_max=0)
            sc.source_gap(2 * desc.timeout + 50)
            sc.send(beats[cut:], gap_max=0)
        elif fault == "lost_tlast":
            beats[-1][2] = 0
            sc.send(beats, gap_max=gap)
            return False
        elif fault == "truncated":
            sc.send(corrupt(sc, "truncated", beats, desc.row_beats), gap_max=gap)
            return False
        else:
            sc.send(corrupt(sc, fault, beats, desc.row_beats), gap_max=gap)
        return True

    # episodes

    def traffic(self, *options):
        """Good and malformed occasions with refused pushes in between."""
        sc = self.sc
        rng = self.rng
        count = int(rng.integers(2, 9))
        open_packet = False
        pending_swap = None
        for i in range(count):
            if len(sc.block.entries) - self.reported_before >= 12 and not open_packet:
                sc.wait_reports(len(sc.block.entries) - 10)
            if rng.random() < 0.15:
                self.refuse(int(rng.choice([2, 3, 4, 5, 6, 7, 8, 9, 10])))
            if rng.random() < 0.05:
                # resume while the writer is not halted
                sc.write(st.REG_CMD, 4)
                assert sc.ring.resume() == (False, False)
            fault = "good" if rng.random() < 0.5 else str(rng.choice(CONTROL_FAULTS))
            if open_packet and fault in ("stray", "swap"):
                fault = "good"
            if i == count - 1 and fault in ("truncated", "lost_tlast", "swap"):
                fault = "good"
            if fault in ("truncated", "lost_tlast"):
                timeout = 0
            elif fault == "timeout":
                timeout = int(rng.integers(64, 600))
            else:
                timeout = int(rng.choice([0, 300, 4096]))
            occ = self.push(timeout=timeout)
            if rng.random() < 0.1 and not open_packet and fault == "good":
                # Refused for a TAG still queued. A malformed packet could be
                # reported before the refusal, so only a good one is used.
                self.refuse(11, tag=occ.desc.tag)
            if fault == "swap":
                second = self.push(timeout=timeout)
                self.send(second)
                pending_swap = occ
                occ = second
            else:
                open_packet = not self.send(occ, fault)
            if pending_swap is not None and not open_packet and rng.random() < 0.5:
                # the packet of the skipped descriptor arrives late and is discarded
                self.send(pending_swap)
                pending_swap = None

    def abort_waiting(self, *options):
        """Abort of the oldest descriptor before any beat, its packet sent afterwards or not."""
        sc = self.sc
        if self.rng.random() < 0.2:
            # nothing queued
            sc.abort(STRAY_TAG, expect_hit=False)
            self.irq |= st.IRQ_ABORT_MISS
        target = self.push()
        nxt = self.push()
        sc.wait_reports(len(sc.block.entries) - 2)
        if self.rng.random() < 0.3:
            sc.abort(nxt.desc.tag, expect_hit=False)
            self.irq |= st.IRQ_ABORT_MISS
        sc.abort(target.desc.tag)
        if self.rng.random() < 0.5:
            self.send(target)
        self.send(nxt, str(self.rng.choice(["good", "good", "missing", "duplicate"])))

    def abort_open(self, *options):
        """Abort with the target's packet open at the ingress."""
        sc = self.sc
        target = self.push(timeout=0)
        nxt = self.push()
        beats = sc.beats_of(target, "natural")
        cut = int(self.rng.integers(1, len(beats)))
        sc.send(beats[:cut], gap_max=3)
        key = hold_source(sc, self.next_mark())
        sc.wait_source(self.mark)
        sc.wait(int(self.rng.integers(0, 100)))
        sc.abort(target.desc.tag)
        sc.host.append(f"SIGNAL {key}")
        if self.rng.random() < 0.7:
            sc.send(beats[cut:], gap_max=3)
        self.send(nxt)

    def abort_race(self, *options):
        """Abort at a random time after the target's last beat, either outcome taken."""
        sc = self.sc
        rng = self.rng
        spec = self.shape(big=rng.random() < 0.3)
        target = self.push(spec)
        nxt = self.push()
        fault = "good" if rng.random() < 0.8 else str(rng.choice(["missing", "overrun", "range"]))
        self.send(target, fault)
        sc.source_mark(self.next_mark())
        self.send(nxt)
        sc.wait_source(self.mark)
        # phase_cycles is a little above the time to the report start, so the
        # narrow window lands on the race most often
        span = phase_cycles(sc, target.desc)
        if rng.random() < 0.5:
            sc.wait(int(rng.integers(span * 5 // 10, span * 11 // 10)))
        else:
            sc.wait(int(rng.integers(0, span + 1500)))
        sc.abort_either(target, target.desc.tag)
        self.irq_unsure |= st.IRQ_ABORT_MISS | st.IRQ_OCC_ERROR

    def fill(self, room):
        """Committed reports that leave room records free, the consumer stalled."""
        sc = self.sc
        while room > 0:
            length = min(65, room)
            if room - length == 1:
                length -= 1
            occ = self.push(self.shape(length=length))
            self.send(occ)
            assert report_length(occ) == length
            room -= length
        sc.wait_reports(len(sc.block.entries))

    def blocked(self, *options):
        """Occasions behind a report held by a full ring or a halted writer."""
        sc = self.sc
        rng = self.rng
        halt = rng.random() < 0.5
        if "halt" in options or "full" in options:
            halt = "halt" in options
        size = sc.ring_size
        sc.host.append("CONSDELAY 0")
        sc.host.append("DRAINCONS")
        sc.host.append("STALL 1")
        if halt:
            resp = int(rng.choice([2, 3]))
            sc.host.append(f"MEMERR 2 {sc.ring_base:x} {16 * size:x} {resp}")
            held = self.push()
            self.send(held)
        else:
            # a held report is at most 65 records, so it must exceed the room
            free = int(rng.integers(0, 64))
            if size - 1 - free == 1:
                free -= 1
            self.fill(size - 1 - free)
            length = max(2, min(65, free + 1 + int(rng.integers(0, 10))))
            held = self.push(self.shape(length=length))
            self.send(held)
        index = sc.block.entries.index(held.entry)
        behind = []
        for _ in range(int(rng.integers(1, 4))):
            occ = self.push()
            fault = "good" if rng.random() < 0.7 else str(rng.choice(["missing", "range", "swap"]))
            if fault == "swap":
                fault = "good"
                skipped = occ
                occ = self.push()
                behind.append(skipped)
            self.send(occ, fault)
            behind.append(occ)
        sc.source_mark(self.next_mark())
        if halt:
            sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
            sc.ring.halt()
            self.irq |= st.IRQ_BUS_ERROR
        else:
            sc.poll(st.REG_STATUS, st.STATUS_RING_FULL, st.STATUS_RING_FULL)
            sc.read(st.REG_IRQ_STATUS, st.IRQ_RING_FULL, st.IRQ_RING_FULL)
        sc.wait_reports(index)
        sc.block.mark_started(index + 1)
        if rng.random() < 0.3:
            # the writer holds a report, so the ring stays enabled
            sc.write(st.REG_CTRL, 1)
            sc.read(st.REG_CTRL, 3)
            if not halt:
                sc.write_ring(st.REG_RING_SIZE, size + 1)
        sc.wait_source(self.mark)
        sc.wait(int(rng.integers(0, 3000)))
        action = rng.random()
        if action < 0.5:
            # A finished report may already have left the detector for the
            # writer, so the abort may miss
            sc.abort_either(behind[0], behind[0].desc.tag)
            self.irq_unsure |= st.IRQ_ABORT_MISS | st.IRQ_OCC_ERROR
        elif action < 0.7:
            sc.abort(held.desc.tag, expect_hit=False)
            self.irq |= st.IRQ_ABORT_MISS
        if rng.random() < 0.3:
            # the held report and the ones behind it still own their tags
            self.refuse(11, tag=held.desc.tag)
            self.refuse(11, tag=behind[0].desc.tag)
        reset = rng.random() < self.case.get("reset", 0.3)
        if "reset" in options or "run" in options:
            reset = "reset" in options
        if reset:
            self.reset(index)
            return
        if halt:
            sc.host.append("MEMERR 2 0 0 0")
            produced = ring_prod_expected(sc)
            if produced is not None:
                sc.read(st.REG_RING_PROD, produced % size)
            if rng.random() < 0.5:
                self.relocate_halted()
            else:
                sc.write(st.REG_CMD, 4)
                sc.ring.resume()
        sc.host.append("STALL 0")
        self.irq_unsure |= st.IRQ_RING_FULL

    def relocate_halted(self):
        sc = self.sc
        base, size = self.geometry()
        sc.host.append(f"RING {base:010x} {size}")
        sc.write_ring(st.REG_RING_BASE_LO, base & 0xFFFFFFFF)
        sc.write_ring(st.REG_RING_BASE_HI, base >> 32)
        sc.write_ring(st.REG_RING_SIZE, size)
        sc.write(st.REG_RING_CONS, 0)
        sc.write(st.REG_CMD, 4)
        resumed, _ = sc.ring.resume()
        assert resumed
        if self.case.get("prod_back_to_back", False):
            sc.read(st.REG_RING_PROD, 0)
        sc.ring_base, sc.ring_size = base, size
        sc.ring_origin = len(sc.block.entries) - sum(1 for e in sc.block.entries if not e.reported)
        sc.host.append("RINGGO")

    def geometry(self):
        rng = self.rng
        size = int(rng.choice([66, 67, 80, 100, 130, 200, 257, 512]))
        where = rng.random()
        if where < 0.2:
            base = (1 << 40) - 16 * size
        elif where < 0.6:
            base = 0x8000_0000 + PAGE * int(rng.integers(1, 16)) - 16 * int(rng.integers(1, size))
        else:
            base = 0x8000_0000 + PAGE * int(rng.integers(16, 64)) + 16 * int(rng.integers(0, 256))
        return base, size

    def bus_error_partial(self, *options):
        """Error region from a 4 KB boundary inside the ring, crossed by a later report."""
        sc = self.sc
        rng = self.rng
        self.ring_geometry(straddle=True)
        boundary = (sc.ring_base // PAGE + 1) * PAGE
        first = (boundary - sc.ring_base) // 16
        resp = int(rng.choice([2, 3]))
        sc.host.append(f"MEMERR 3 {boundary:x} {PAGE:x} {resp}")
        prod = 0
        hit = None
        for _ in range(int(rng.integers(1, 6))):
            occ = self.push(self.shape(length=int(rng.integers(2, 66))))
            self.send(occ)
            length = report_length(occ)
            slots = {(prod + i) % sc.ring_size for i in range(length)}
            if any(first <= s < first + PAGE // 16 for s in slots):
                hit = occ
                break
            prod = (prod + length) % sc.ring_size
        if hit is None:
            sc.host.append("MEMERR 3 0 0 0")
            return
        index = sc.block.entries.index(hit.entry)
        nxt = self.push()
        self.send(nxt)
        sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
        sc.ring.halt()
        self.irq |= st.IRQ_BUS_ERROR
        sc.wait_reports(index)
        sc.read(st.REG_RING_PROD, prod)
        sc.block.mark_started(index + 1)
        if rng.random() < 0.5:
            sc.abort_either(nxt, nxt.desc.tag)
            self.irq_unsure |= st.IRQ_ABORT_MISS | st.IRQ_OCC_ERROR
        sc.host.append("MEMERR 3 0 0 0")
        relocate = rng.random() >= 0.3
        if "relocate" in options or "resume" in options:
            relocate = "relocate" in options
        if relocate:
            self.relocate_halted()
        else:
            sc.write(st.REG_CMD, 4)
            sc.ring.resume()

    def queue_full(self, *options):
        """Sixteen descriptors waiting, refusals at the boundary, then the packets."""
        sc = self.sc
        rng = self.rng
        occs = [self.push(dict(streams=1, symbols=1, roots=[int(rng.integers(1, 139))], ncs=17,
                               shifts=8)) for _ in range(15)]
        if rng.random() < 0.5:
            # one below the boundary the field reason is stored
            reason = int(rng.choice([3, 5, 9, 11]))
            occ = self.refuse(reason, tag=occs[2].desc.tag if reason == 11 else None)
            assert occ.entry is None
        occs.append(self.push(dict(streams=1, symbols=1, roots=[int(rng.integers(1, 139))],
                                   ncs=17, shifts=8)))
        sc.read(st.REG_STATUS, (16 << 4) | (1 << 3), 0x1F9)
        for reason in rng.choice([2, 3, 7, 11], 2):
            tag = occs[3].desc.tag if reason == 11 else None
            occ = self.refuse(int(reason), tag=tag)
            assert occ.entry is None
        if rng.random() < 0.5:
            sc.abort(occs[0].desc.tag)
            sc.wait_reports(len(sc.block.entries) - 15)
            again = self.push(dict(streams=1, symbols=1, roots=[5], ncs=17, shifts=8),
                              tag=occs[0].desc.tag)
            occs = occs[1:] + [again]
            sc.read(st.REG_STATUS, (16 << 4) | (1 << 3), 0x1F8)
        # the source waits until the refusals are done, because the error
        # reports of skipped descriptors would free entries
        sc.sync()
        start = int(rng.integers(0, 4))
        for occ in occs[start:]:
            self.send(occ)

    def ring_geometry(self, *options, straddle=False):
        """New ring base and size with the writer idle, refused settings on the way."""
        sc = self.sc
        rng = self.rng
        self.drain()
        sc.host.append("PAUSE")
        sc.write_ring(st.REG_CTRL, 1)
        if rng.random() < 0.3:
            sc.write_ring(st.REG_RING_SIZE, int(rng.integers(0, 66)))
            self.irq |= st.IRQ_RING_CFG
        base, size = self.geometry()
        if straddle:
            size = max(size, 130)
            base = 0x8000_0000 + PAGE * int(rng.integers(1, 16)) - 16 * int(rng.integers(1, 64))
        if rng.random() < 0.2:
            top = (1 << 40) - 16 * 66 + 16
            sc.write_ring(st.REG_RING_BASE_LO, top & 0xFFFFFFFF)
            sc.write_ring(st.REG_RING_BASE_HI, top >> 32)
            sc.write_ring(st.REG_RING_SIZE, 66)
            sc.write_ring(st.REG_CTRL, 3)
            assert not sc.ring.enable
            self.irq |= st.IRQ_RING_CFG
        sc.host.append(f"RING {base:010x} {size}")
        sc.write_ring(st.REG_RING_BASE_LO, base & 0xFFFFFFFF)
        sc.write_ring(st.REG_RING_BASE_HI, base >> 32)
        sc.write_ring(st.REG_RING_SIZE, size)
        sc.write(st.REG_RING_CONS, 0)
        sc.write_ring(st.REG_CTRL, 3)
        assert sc.ring.enable
        sc.ring_base, sc.ring_size = base, size
        sc.ring_origin = len(sc.block.entries)
        if not self.case.get("prod_back_to_back", False):
            sc.wait(1)
        sc.read(st.REG_RING_PROD, 0)
        sc.host.append("RINGGO")
        sc.host.append(f"CONSDELAY {int(rng.choice([0, 0, 200, 3000]))}")
        self.drain()

    def reset(self, keep):
        """Reset with the first keep reports of the section committed."""
        sc = self.sc
        rng = self.rng
        cycles = int(rng.choice([1, 2, 3, 20]))
        mode = int(rng.integers(0, 4))
        sc.reset(keep, cycles)
        sc.host[-1] = f"RESET {cycles} {mode}"
        sc.host.append("STALL 0")
        sc.host.append("CONSDELAY 0")
        for region in range(4):
            sc.host.append(f"MEMERR {region} 0 0 0")
        base, size = self.geometry()
        sc.setup(ring_base=base, ring_size=size, irq_enable=int(rng.integers(0, 256)))
        sc.ring_origin = 0
        self.irq = 0
        self.irq_unsure = 0
        sc.read(st.REG_IRQ_STATUS, 0, 0xFF)
        self.clear_counts()

    def reset_random(self, *options):
        """Reset at a random time with occasions in processing and reports committing."""
        sc = self.sc
        rng = self.rng
        occs = [self.push() for _ in range(int(rng.integers(1, 5)))]
        for occ in occs:
            self.send(occ, "good" if rng.random() < 0.8 else "missing")
        sc.source_mark(self.next_mark())
        sc.wait_source(self.mark)
        sc.wait(int(rng.integers(0, sum(phase_cycles(sc, o.desc) for o in occs))))
        # The testbench takes any prefix of the kept reports before the reset
        self.reset(len(sc.block.entries))

    def reset_open(self, *options):
        """Reset with a packet held open and later descriptors waiting."""
        sc = self.sc
        rng = self.rng
        target = self.push(timeout=0)
        for _ in range(int(rng.integers(0, 4))):
            self.push()
        keep = sc.block.entries.index(target.entry)
        beats = sc.beats_of(target, "natural")
        sc.send(beats[:int(rng.integers(1, len(beats)))], gap_max=3)
        hold_source(sc, self.next_mark())
        sc.wait_source(self.mark)
        sc.wait(int(rng.integers(0, 200)))
        self.reset(keep)

    def run(self):
        sc = self.sc
        rng = self.rng
        base, size = self.geometry()
        sc.setup(ring_base=base, ring_size=size, irq_enable=int(rng.integers(0, 256)))
        sc.ring_origin = 0
        self.clear_counts()
        weights = self.case.get("weights", {})
        kinds = list(CONTROL_EPISODES)
        p = np.array([float(weights.get(k, 0.0 if weights else 1.0)) for k in kinds])
        sequence = self.case.get("sequence")
        for index in range(len(sequence) if sequence else self.case["episodes"]):
            # a listed episode may carry options after its name
            kind, *options = (sequence[index] if sequence
                              else str(rng.choice(kinds, p=p / p.sum()))).split()
            sc.comment(f"episode {kind} {' '.join(options)}")
            getattr(self, kind)(*options)
            self.drain()
        return 0


def ring_prod_expected(sc):
    """Producer index from the committed report lengths since the ring was last reset."""
    total = 0
    for entry, records in sc.block.reports()[sc.ring_origin:]:
        alternative = sc.alternatives.get(id(entry))
        if alternative is not None and len(alternative) != len(records):
            return None
        if entry.reported:
            total += len(records)
    return total


def scenario_control(sc, case):
    return Control(sc, case).run()


# ----------------------------------------------------------------------------
# Preamble-free covariance source
# ----------------------------------------------------------------------------

REJECT_FREE_COUNT = 12
FREE_SPEC = dict(roots=[3, 4], ncs=17, shifts=8, cov_src=1)


def band_signal(rng, desc, interferer_db=15.0, ues=2, comb=False):
    """Random preambles with noise and interferers over the whole row."""
    return random_signal(rng, desc, interferer_db, ues=ues, comb=comb, guard="band")


def free_symbol_limit(sc, lra):
    """Fewest symbols that FREE_COUNT admits at the full stream count of the build."""
    return -(-2 * sc.num_streams // lm.FREE_BINS[lra])


def free_count_refusals(sc, tags, lra, queued_tag=None):
    """Pushes refused at the FREE_COUNT limit, and the reasons checked ahead of it."""
    limit = free_symbol_limit(sc, lra)
    base = dict(FREE_SPEC, lra=lra, kbar=lm.FREE_BINS[lra] // 2)
    cases = []
    if limit > 1:
        cases.append(("free_count", dict(base, symbols=limit - 1, ncoh=limit - 1), REJECT_FREE_COUNT))
        cases.append(("free_count_symbols", dict(base, symbols=limit - 1, ncoh=limit), 5))
    if limit > 1 and queued_tag is not None:
        cases.append(("free_count_tag", dict(base, symbols=limit - 1, ncoh=limit - 1), REJECT_TAG))
    for name, spec, reason in cases:
        tag = queued_tag if reason == REJECT_TAG else tags.value
        desc = build_desc(sc, spec, tag)
        sc.push(f"refused_{name}", desc, expect_reason=reason)
    return len(cases)


def scenario_free_alternate(sc, case):
    """Back-to-back occasions alternating the two sources, the same rows for both."""
    sc.setup(ring_size=1024)
    tags = Tags(0x50)
    occs = []
    for item in case["occasions"]:
        rows = None
        for source in (0, 1):
            desc = build_desc(sc, dict(item, cov_src=source), tags.next())
            if rows is None:
                rows = st.make_rows(sc.rng, desc, band_signal(sc.rng, desc))
            occs.append(sc.push(f"alternate_{source}", desc, rows=rows, expect_reason=0))

    # at the FREE_COUNT limit, refused one symbol below it
    limit = free_symbol_limit(sc, 0)
    free_count_refusals(sc, tags, 0, queued_tag=occs[0].desc.tag)
    spec = dict(FREE_SPEC, streams="full", symbols=limit, ncoh=limit, kbar=4)
    desc = build_desc(sc, spec, tags.next())
    occs.append(sc.push("free_count_limit", desc, band_signal(sc.rng, desc), expect_reason=0))
    for occ in occs:
        sc.send(sc.beats_of(occ, "natural"), gap_max=0)
    return 0


def scenario_free_rank(sc, case):
    """Two identical streams, guard subcarriers included, through retry and fallback."""
    sc.setup(ring_size=1024)
    tags = Tags(0x60)
    wanted = {"retry": lm.FLAG_RETRY, "fallback": lm.FLAG_RETRY | lm.FLAG_FALLBACK}
    for want in ("retry", "fallback"):
        retry_load = 4096 if want == "retry" else 0
        spec = dict(streams="full", symbols=case["symbols"], ncoh=case["symbols"], roots=[29],
                    ncs=17, shifts=8, load=0, retry_load=retry_load, cov_src=1)
        for _ in range(200):
            desc = build_desc(sc, spec, tags.value)
            sig = Signal(ues=[Ue(0, 2, 3.0, -6.0)], interferers=[Interferer(10.0)],
                         noise_rms=2.0 ** 11, copy_stream=0, guard="band")
            rows = st.make_rows(sc.rng, desc, sig)
            res = lm.process_packet(desc, rows)
            if res.flags & (lm.FLAG_RETRY | lm.FLAG_FALLBACK) == wanted[want]:
                break
        else:
            raise RuntimeError(f"no stimulus gives a Cholesky {want}")
        assert rows[(0, 0)] == rows[(1, 0)]
        tags.next()
        occ = sc.push(f"free_rank_{want}", desc, rows=rows, expect_reason=0)
        sc.send_occasion(occ)
    return 0


def free_rank_rows(sc, spec, tag):
    """Rows of a preamble-free occasion whose first Cholesky attempt fails."""
    for _ in range(200):
        desc = build_desc(sc, spec, tag)
        sig = Signal(ues=[Ue(0, 2, 3.0, -6.0)], interferers=[Interferer(10.0)],
                     noise_rms=2.0 ** 11, copy_stream=0, guard="band")
        rows = st.make_rows(sc.rng, desc, sig)
        if lm.process_packet(desc, rows).flags & lm.FLAG_RETRY:
            return desc, rows
    raise RuntimeError("no stimulus gives a Cholesky retry")


def scenario_free_abort(sc, case):
    """Abort of a preamble-free occasion in its Cholesky, a sequence-source occasion queued."""
    sc.setup(ring_size=256)
    tags = Tags(0x78)
    symbols = free_symbol_limit(sc, 0) + 1
    spec = dict(FREE_SPEC, streams="full", symbols=symbols, ncoh=symbols, load=0,
                retry_load=4096)
    queued = dict(streams="full", symbols=4, roots=[5], ncs=17, shifts=8)
    for fraction, rank in case["delays"]:
        delay = int(fraction * CHOL_CYCLES[sc.num_streams])
        sc.wait_reports(len(sc.block.entries))
        if rank:
            desc, rows = free_rank_rows(sc, spec, tags.next())
            target = sc.push("free_abort_retry", desc, rows=rows, expect_reason=0)
        else:
            desc = build_desc(sc, spec, tags.next())
            target = sc.push("free_abort", desc, band_signal(sc.rng, desc), expect_reason=0)
        desc = build_desc(sc, queued, tags.next())
        nxt = sc.push("queued_sequence", desc, band_signal(sc.rng, desc, ues=1), expect_reason=0)
        sc.send_occasion(target)
        sc.send_occasion(nxt)
        sc.host.append("WAITCHOL")
        sc.wait(delay)
        sc.abort(target.desc.tag)
    return 0


def scenario_free_reset(sc, case):
    """Reset in the Cholesky of a preamble-free occasion, a sequence-source occasion queued."""
    sc.setup(ring_size=256)
    tags = Tags(0x88)
    symbols = free_symbol_limit(sc, 0) + 1
    spec = dict(FREE_SPEC, streams="full", symbols=symbols, ncoh=symbols)
    queued = dict(streams="full", symbols=4, roots=[5], ncs=17, shifts=8)

    desc = build_desc(sc, spec, tags.next())
    occ = sc.push("before_reset", desc, band_signal(sc.rng, desc), expect_reason=0)
    sc.send_occasion(occ)
    sc.wait_reports(len(sc.block.entries))
    kept = len(sc.block.entries)

    desc = build_desc(sc, spec, tags.next())
    target = sc.push("reset_in_cholesky", desc, band_signal(sc.rng, desc), expect_reason=0)
    desc = build_desc(sc, queued, tags.next())
    nxt = sc.push("queued_sequence", desc, band_signal(sc.rng, desc, ues=1), expect_reason=0)
    sc.send_occasion(target)
    beats = sc.beats_of(nxt, "natural")
    sc.send(beats[:len(beats) // 2])
    sc.host.append("WAITCHOL")
    sc.wait(int(case["delay"] * CHOL_CYCLES[sc.num_streams]))
    sc.reset(keep=kept)
    sc.host.append("COVERED chol_reset")

    # both sources after the reset
    sc.setup(ring_size=128, ring_base=0x8000_8000)
    for source in (1, 0):
        desc = build_desc(sc, dict(spec, cov_src=source), tags.next())
        occ = sc.push("after_reset", desc, band_signal(sc.rng, desc), expect_reason=0)
        sc.send_occasion(occ)
    return 0


def scenario_free_lra839(sc, case):
    """LRA 839 with the preamble-free source, refusals at the FREE_COUNT limit first."""
    sc.setup(ring_size=1024)
    tags = Tags(0x98)
    free_count_refusals(sc, tags, 1)
    for item in case["occasions"]:
        desc = build_desc(sc, dict(item["desc"], lra=1, cov_src=1), tags.next())
        if sc.num_streams < desc.streams:
            continue
        occ = sc.push(item["name"], desc, build_signal(dict(item["signal"], guard="band")),
                      expect_reason=0)
        sc.send_occasion(occ)
    return 0


def heat_guard(rng, desc, mant, exps, kind):
    """Hot guard parts or a hot guard-only block, from rows of 15-bit parts.

    Kind "parts" gives the guard parts that share a beat with sequence
    subcarriers magnitudes of 16,384 or more, so only the preamble-free fit set
    renormalizes their beat. Kind "block" raises every resource block without
    sequence subcarriers to one exponent above every sequence block of its
    stream and leaves every part within 15 bits, so the block alone moves the
    preamble-free stream exponent. Kind "saturated" puts every block holding a
    guard subcarrier at exponent 15 with full-scale guard parts, which counts
    its beats as saturated under either source.
    """
    row = mant.shape[2]
    guard = np.ones(row, dtype=bool)
    guard[desc.kbar:desc.kbar + desc.length] = False
    guard_only = guard.reshape(-1, 12).all(axis=1)
    mixed = guard & ~np.repeat(guard_only, 12)
    for a in range(desc.streams):
        if kind == "saturated":
            exps[a][:, guard.reshape(-1, 12).any(axis=1)] = 15
            size = (desc.symbols, int(guard.sum()), 2)
            mant[a][:, guard] = np.where(rng.integers(0, 2, size=size) == 1, 32767, -32768)
        elif kind == "parts":
            size = (desc.symbols, int(mixed.sum()), 2)
            magnitude = rng.integers(16384, 32768, size=size)
            sign = rng.choice([-1, 1], size=size)
            mant[a][:, mixed] = np.clip(magnitude * sign, -32768, 32767)
        else:
            exps[a][:, guard_only] = int(exps[a][:, ~guard_only].max()) + 1
            cold = np.repeat(guard_only, 12)
            mant[a][:, cold] = rng.integers(-16384, 16384, size=(desc.symbols, int(cold.sum()), 2))
    return mant, exps


def scenario_free_guard(sc, case):
    """Hot guard parts and hot guard-only blocks under both sources at the edges of kbar."""
    sc.setup(ring_size=1024)
    tags = Tags(0xB0)
    for lra, kbars in ((0, case["kbar_139"]), (1, case["kbar_839"])):
        kinds = ("parts", "saturated") if lra == 0 else ("parts", "block", "saturated")
        for kbar in kbars:
            sc.wait_reports(len(sc.block.entries))
            for kind in kinds:
                symbols = 2 if lra == 0 else 1
                spec = dict(lra=lra, kbar=kbar, streams=4, symbols=symbols, ncoh=1, roots=[13],
                            ncs=17, shifts=8)
                probe = build_desc(sc, spec, 0)
                sig = Signal(ues=[Ue(0, 3, 2.5, -6.0)], interferers=[Interferer(12.0)],
                             noise_rms=2.0 ** 11, mantissa_bits=15, guard="band")
                full, guard = st.synthesize_band(sc.rng, probe, sig)
                mant, exps = st.quantize(sc.rng, probe, full, guard, sig)
                mant, exps = heat_guard(sc.rng, probe, mant, exps, kind)
                rows = st.pack_rows(probe, mant, exps)

                # the sequence source sees the guard subcarriers only in the saturated count
                quiet = mant.copy()
                quiet[:, :, guard] = 0
                seq_res = lm.process_packet(probe, rows)
                quiet_res = lm.process_packet(probe, st.pack_rows(probe, quiet, exps))
                assert (seq_res.sat_beats > 0) == (kind == "saturated") and quiet_res.sat_beats == 0
                counted = ((0xFFFF << 48) | (lm.FLAG_INPUT_SAT << 40))
                assert [r & ~counted for r in lm.report_records(seq_res, 0, 0)] \
                    == [r & ~counted for r in lm.report_records(quiet_res, 0, 0)]

                # a hot block raises the preamble-free stream exponent by exactly one
                free_desc = build_desc(sc, dict(spec, cov_src=1), 0)
                free_res = lm.process_packet(free_desc, rows)
                raised = free_res.debug["stream_exp"] - seq_res.debug["stream_exp"]
                assert all(raised == 1) if kind == "block" else all(raised >= 0), raised

                # in bypass the hot block sets the word exponents of the whitened rows
                for bypass in ((0, 1) if kind == "block" else (0,)):
                    for source in (0, 1):
                        desc = build_desc(sc, dict(spec, cov_src=source, bypass=bypass),
                                          tags.next())
                        occ = sc.push(f"hot_guard_{kind}_{lra}_{kbar}_{source}", desc,
                                      rows=rows, expect_reason=0)
                        sc.send_occasion(occ)
    return 0


# ----------------------------------------------------------------------------
# Restricted cyclic-shift sets
# ----------------------------------------------------------------------------

RS_SPEC = dict(lra=1, kbar=12, streams=2, symbols=1, ncs=26, cs_set=lm.CS_TYPE_A)
RS_QUEUED = dict(lra=1, kbar=3, streams=2, symbols=1, roots=[129, 710], ncs=64, shifts=13)
RS_LATE_DELAY = 0.6


def root_of(du, sign):
    """Root u whose shift distance is du with sign s."""
    return pow(du if sign > 0 else lm.LRA_LENGTH[1] - du, -1, lm.LRA_LENGTH[1])


def rs_roots(spec):
    """Root list of a case entry, given as u or as {"du": du, "sign": s}."""
    roots = []
    for root in spec:
        roots.append(root_of(root["du"], root.get("sign", 1)) if isinstance(root, dict) else root)
    return roots


def rs_desc(sc, spec, tag):
    spec = dict(RS_SPEC, **spec)
    spec["roots"] = rs_roots(spec.get("roots", [1]))
    return build_desc(sc, spec, tag)


def rs_zone_list(desc):
    """(root entry, shift, zone start) of every searched zone in walk order."""
    walked, searched, _ = lm.root_walk(desc)
    zones = [(root.r, v, start) for root in walked for v, start in enumerate(root.starts)]
    return zones[:searched]


RS_EDGE_DELAYS = {"low": 0.0, "high": -0.05, "inner_low": 0.9, "inner_high": -0.9}


def rs_delay(sc, desc, delay):
    """Delay in samples: a number, a named place at the zone edges, or random.

    The inner places lie one bin plus the rounding of the ghost offset inside
    the zone, so the peak of a moved user stays in its zone.
    """
    if delay in RS_EDGE_DELAYS:
        value = RS_EDGE_DELAYS[delay]
        return value if value >= 0 else desc.ncs + value
    if delay is None:
        return float(sc.rng.uniform(0.9, desc.ncs - 1.5))
    return float(delay)


def rs_users(sc, desc, spec):
    """Users of an occasion, placed on zones in walk order unless entry and shift are given.

    Every placed user takes the next searched zone, or the zone "step" places
    further, so that users sit in distinct zones of the walk.
    """
    zones = rs_zone_list(desc)
    users = []
    place = spec.get("first_zone", 0)
    step = spec.get("zone_step", 1)
    for user in spec.get("users", []):
        user = dict(user)
        if "shift" in user:
            entry = user.pop("root_entry", 0)
            shift = user.pop("shift")
            if shift == "last":
                shift = len(lm.root_walk(desc)[0][entry].starts) - 1
        else:
            assert place < len(zones), f"only {len(zones)} zones searched"
            entry, shift, _ = zones[place]
            place += step
        delay = rs_delay(sc, desc, user.pop("delay", None))
        expect = user.pop("expect_ghost", None)
        if user.get("steer") == "unit" or spec.get("steer") == "unit":
            user["steer"] = np.ones(desc.streams)
        users.append((Ue(root_entry=entry, shift=shift, delay=delay,
                         snr_db=user.pop("snr_db", spec.get("snr_db", -8.0)),
                         taps=user.pop("taps", 1), **user), expect))
    return users


def rs_preamble(desc, ue):
    walked, _, _ = lm.root_walk(desc)
    return walked[ue.root_entry].base + ue.shift


def rs_check(desc, result, users):
    """Ghost sign and timing of users whose ghost position is stated, against the physics.

    An offset of e spacings moves the energy of a user to its term round(e)
    in the sign of the offset, so the ghost position reported must be that
    term, and the timing must stay within one sample of the true delay.
    """
    found = {d.preamble: d for d in result.detections}
    span = desc.length * desc.nfft
    for ue, expect in users:
        if expect is None:
            continue
        p = rs_preamble(desc, ue)
        assert p in found, f"tag {desc.tag}: preamble {p} of a user at {ue.freq_error} not detected"
        d = found[p]
        assert d.ghost == expect, \
            f"tag {desc.tag}: preamble {p} at {ue.freq_error} spacings has ghost {d.ghost}, " \
            f"physics {expect}"
        error = (d.timing - ue.delay * desc.nfft + span // 2) % span - span // 2
        assert abs(error) <= desc.nfft, \
            f"tag {desc.tag}: preamble {p} timing {d.timing} against delay {ue.delay}"


def rs_check_header(desc, result, expect):
    """Searched count and roots-short flag stated by the case, and the empty walk."""
    if expect is None:
        return
    got = dict(searched=result.searched, short=result.roots_short)
    assert got == expect, f"tag {desc.tag}: header {got}, stated {expect}"
    if expect["searched"] == 0:
        assert not result.detections and result.noise_sum == 0 and result.noise_bins == 0, \
            f"tag {desc.tag}: an occasion without a correlated root has records or noise"


def rs_dc_rows(desc, value):
    """Rows whose only nonzero sample is the first sequence subcarrier.

    The transform of a lone first subcarrier is exactly flat, so every bin of
    the combined metric ties and every zone takes its first bin.
    """
    row = desc.row_beats * 4
    mant = np.zeros((desc.streams, desc.symbols, row, 2), dtype=np.int64)
    mant[:, :, desc.kbar, 0] = value
    exps = np.zeros((desc.streams, desc.symbols, row // 12), dtype=np.int64)
    return st.pack_rows(desc, mant, exps)


def rs_check_flat(desc, result):
    """Ties of a flat profile: first bin of every zone, ghost term 0, threshold at 256."""
    walked, searched, _ = lm.root_walk(desc)
    expected = {}
    bins = np.arange(desc.nfft, dtype=np.int64)
    span = desc.length * desc.nfft
    for root in walked:
        for v, start in enumerate(root.starts):
            if root.base + v < searched:
                wv = (bins * desc.length + start * desc.nfft) % span
                expected[root.base + v] = int(wv[wv < desc.ncs * desc.nfft].min())
    if desc.threshold >= 256:
        expected = {}
    got = {d.preamble: d.timing for d in result.detections}
    assert got == expected, f"tag {desc.tag}: flat profile gives {got}, ties give {expected}"
    assert all(d.ghost == 0 for d in result.detections), f"tag {desc.tag}: ghost on a flat profile"


def rs_signal(sc, desc, item, users):
    spec = dict(item.get("signal", {}))
    intfs = [Interferer(**i) for i in spec.pop("interferers", [])]
    return Signal(ues=[ue for ue, _ in users], interferers=intfs, **spec)


def rs_refusals(sc, tags, refusals):
    for spec in refusals:
        spec = dict(spec)
        reason = spec.pop("reason")
        desc = rs_desc(sc, spec, tags.value)
        sc.push("refused", desc, expect_reason=reason)


def scenario_restricted(sc, case):
    """Restricted-set occasions with placed users, checked against the physics where stated."""
    sc.setup(ring_size=case.get("ring_size", 1024))
    tags = Tags(case.get("first_tag", 0xA0))
    rs_refusals(sc, tags, case.get("refusals", []))
    for item in case["occasions"]:
        desc = rs_desc(sc, item["desc"], tags.next())
        if sc.num_streams < desc.streams:
            continue
        users = rs_users(sc, desc, item)
        if "dc" in item:
            rows = rs_dc_rows(desc, item["dc"])
        else:
            rows = st.make_rows(sc.rng, desc, rs_signal(sc, desc, item, users))
        result = lm.process_packet(desc, rows)
        rs_check(desc, result, users)
        if "dc" in item:
            rs_check_flat(desc, result)
        rs_check_header(desc, result, item.get("expect_header"))
        occ = sc.push(item.get("name", "restricted"), desc, rows=rows, expect_reason=0)
        if case.get("readback", False):
            sc.read(st.REG_DESC0, desc.registers()[0])
        occs = [occ]
        if item.get("queued", False):
            desc = build_desc(sc, RS_QUEUED, tags.next())
            occs.append(sc.push("queued_unrestricted", desc,
                                random_signal(sc.rng, desc, 10.0, ues=2), expect_reason=0))
        for occ in occs:
            sc.send(sc.beats_of(occ, item.get("order", "random")), gap_max=item.get("gap_max", 3))
        if item.get("drain", False):
            sc.wait_reports(len(sc.block.entries))
    return 0


RS_TIE_INDICES = (0, 256, 512, 768)
RS_TIE_PAIRS = {lm.CS_TYPE_A: ((0, -1), (0, 1), (-1, 1)),
                lm.CS_TYPE_B: tuple((a, b) for n, a in enumerate(lm.GHOST_ORDER)
                                    for b in lm.GHOST_ORDER[n + 1:])}


def rs_pattern_rows(desc, values):
    """Rows whose only nonzero samples sit at sequence subcarriers that are
    multiples of N / 4.

    The transform of such a row has period 4 in the bin, and with samples of a
    few units the profile takes a few small values, so the combined metric and
    the ghost terms meet exact ties in most zones.
    """
    row = desc.row_beats * 4
    mant = np.zeros((desc.streams, desc.symbols, row, 2), dtype=np.int64)
    for index, (re, im) in zip(RS_TIE_INDICES, values):
        mant[:, :, desc.kbar + index] = (re, im)
    exps = np.zeros((desc.streams, desc.symbols, row // 12), dtype=np.int64)
    return st.pack_rows(desc, mant, exps)


def rs_tie_roots(sc, ncs, cs_set, count):
    roots = []
    while len(roots) < count:
        u = int(sc.rng.integers(1, lm.LRA_LENGTH[1]))
        if u not in roots and lm.shift_plan(lm.shift_distance(u)[0], ncs, cs_set):
            roots.append(u)
    return roots


def rs_tie_kinds(desc, result):
    """Kinds of the ties met at detected peaks, with one line per tie.

    A metric tie counts when the next bin of equal metric after the peak lies
    in the same group of four, counted from the first bin of the zone or by
    transform word. A ghost tie counts as the pairs of its winner with each
    other term sharing the largest value.
    """
    kinds = set()
    lines = []
    for tie in result.ties:
        if not tie.detected:
            continue
        where = f"tag {desc.tag} preamble {tie.preamble}"
        if tie.metric_bins:
            distance = (tie.metric_bins[0] - tie.peak_bin) % desc.nfft
            position = (tie.peak_bin - tie.first_bin) % desc.nfft
            own = position // 4 == (position + distance) // 4
            word = tie.peak_bin + distance < desc.nfft and \
                tie.peak_bin // 4 == (tie.peak_bin + distance) // 4
            if own:
                kinds.add((desc.cs_set, "zone", distance))
            if word:
                kinds.add((desc.cs_set, "word", distance))
            if own or word:
                lines.append(f"{where}: metric tie of bins {tie.peak_bin} and "
                             f"{tie.metric_bins[0]}, distance {distance}, one group of four "
                             f"from the zone start {'yes' if own else 'no'}, one word "
                             f"{'yes' if word else 'no'}")
        if len(tie.terms) > 1:
            for other in tie.terms[1:]:
                kinds.add((desc.cs_set, "ghost", (tie.terms[0], other)))
            lines.append(f"{where}: ghost tie of terms "
                         + " ".join(f"{k:+d}" for k in tie.terms)
                         + f" at bin {tie.peak_bin}, term {tie.terms[0]:+d} wins")
    return kinds, lines


def rs_tie_needed(cs_set):
    needed = {(cs_set, "ghost", pair) for pair in RS_TIE_PAIRS[cs_set]}
    needed |= {(cs_set, way, distance) for way in ("zone", "word") for distance in (1, 2, 3)}
    return needed


def scenario_rs_tie(sc, case):
    """Exact ties of the combined metric and of the ghost terms on constructed rows.

    Every occasion takes the first of its candidate sample patterns that adds a
    kind of tie not yet met, and the vectors are refused unless every kind of
    metric tie inside a group of four and every pair of ghost terms was met at
    a detected peak of both sets.
    """
    sc.setup(ring_size=1024)
    tags = Tags(case.get("first_tag", 0x60))
    met = set()
    needed = set()
    for item in case["occasions"]:
        spec = dict(item["desc"])
        cs_set = spec["cs_set"]
        spec["roots"] = rs_tie_roots(sc, spec["ncs"], cs_set, spec.pop("root_count"))
        desc = rs_desc(sc, spec, tags.next())
        needed |= rs_tie_needed(cs_set)
        amplitude = item["amplitude"]
        chosen = None
        for _ in range(case["attempts"]):
            values = [tuple(int(v) for v in sc.rng.integers(-amplitude, amplitude + 1, 2))
                      for _ in RS_TIE_INDICES]
            rows = rs_pattern_rows(desc, values)
            result = lm.process_packet(desc, rows)
            kinds, lines = rs_tie_kinds(desc, result)
            if chosen is None or len(kinds - met) > len(chosen[2] - met):
                chosen = (values, rows, kinds, lines)
        values, rows, kinds, lines = chosen
        met |= kinds
        print(f"tag {desc.tag}: CS_SET {cs_set}, NCS {desc.ncs}, roots {desc.roots}, "
              f"samples {values} at sequence subcarriers {list(RS_TIE_INDICES)}")
        for line in lines:
            print("tie " + line)
        occ = sc.push("rs_tie", desc, rows=rows, expect_reason=0)
        sc.send(sc.beats_of(occ, "random"), gap_max=2)
    missing = sorted(needed - met, key=str)
    assert not missing, f"ties not met at a detected peak: {missing}"
    print(f"ties met at detected peaks: {len(met)} kinds, every metric tie inside a group of "
          f"four at distances 1 to 3 and every pair of ghost terms of both sets")
    sc.wait_reports(len(sc.block.entries))
    return 0


def scenario_rs_alternate(sc, case):
    """Back-to-back occasions on the same rows alternating the three sets."""
    sc.setup(ring_size=1024)
    tags = Tags(0xB0)
    for item in case["occasions"]:
        rows = None
        for cs_set in case["sets"]:
            spec = dict(item["desc"], cs_set=cs_set)
            if cs_set == lm.CS_UNRESTRICTED:
                spec.update(item["unrestricted"])
            desc = rs_desc(sc, spec, tags.next())
            if rows is None:
                placed = rs_desc(sc, dict(item["desc"], cs_set=item.get("rows_set", 1)), 0)
                users = rs_users(sc, placed, item)
                rows = st.make_rows(sc.rng, placed, rs_signal(sc, placed, item, users))
            occ = sc.push(f"alternate_{cs_set}", desc, rows=rows, expect_reason=0)
            sc.send(sc.beats_of(occ, "natural"), gap_max=0)
    return 0


def rs_occasion(sc, spec, tag, item):
    desc = rs_desc(sc, spec, tag)
    users = rs_users(sc, desc, item)
    return desc, st.make_rows(sc.rng, desc, rs_signal(sc, desc, item, users))


def rs_lanes(sc):
    return 2 if sc.num_streams == 16 else 1


def rs_phase_starts(sc, desc):
    """Cycles from the last beat to the start of every phase and of every correlated root."""
    times = lm.phase_times(desc, sc.num_streams, rs_lanes(sc))
    starts = {}
    clock = 0
    for phase in ("end", "covariance", "cholesky", "whitening"):
        starts[phase] = clock
        clock += times[phase]
    walked, _, _ = lm.root_walk(desc)
    transform = desc.groups * -(-desc.streams // rs_lanes(sc)) * desc.nfft // 4
    roots = []
    exposed = True
    for root in walked:
        if exposed:
            clock += lm.root_prep_cycles(root.u, desc.length)
        exposed = not root.starts
        if exposed:
            continue
        roots.append(clock)
        clock += max(transform, lm.restricted_scan_cycles(desc, root.zones))
    starts["roots"] = roots
    return starts, times


def rs_abort_delays(sc, desc, points):
    """Abort delays after the last beat at named points of the occasion."""
    starts, times = rs_phase_starts(sc, desc)
    delays = []
    for point in points:
        if point in ("covariance", "cholesky", "whitening"):
            delays.append(int(starts[point] + times[point] // 2))
        elif point == "first_root":
            delays.append(int(starts["roots"][0] + 50))
        elif point == "late_root":
            roots = starts["roots"]
            delays.append(int(roots[max(0, len(roots) - 2)] * RS_LATE_DELAY
                              + roots[0] * (1 - RS_LATE_DELAY)))
        else:
            delays.append(int(point))
    return delays


def scenario_rs_abort(sc, case):
    """Aborts of a restricted-set occasion in each phase, an unrestricted one queued."""
    sc.setup(ring_size=256)
    tags = Tags(0xC0)
    item = case["target"]
    desc = rs_desc(sc, item["desc"], 0)
    delays = rs_abort_delays(sc, desc, case["points"])
    print(f"abort delays after the last beat {delays}")
    for mark, delay in enumerate(delays):
        sc.wait_reports(len(sc.block.entries))
        desc, rows = rs_occasion(sc, item["desc"], tags.next(), item)
        target = sc.push("rs_abort_target", desc, rows=rows, expect_reason=0)
        desc = build_desc(sc, RS_QUEUED, tags.next())
        nxt = sc.push("queued_unrestricted", desc, random_signal(sc.rng, desc, 10.0, ues=2),
                      expect_reason=0)
        sc.send(sc.beats_of(target, "random"), gap_max=0, mark=mark)
        sc.send_occasion(nxt)
        sc.wait_source(mark)
        sc.wait(delay)
        sc.abort(target.desc.tag)

    # the set and the queue still work after the aborts
    sc.wait_reports(len(sc.block.entries))
    desc, rows = rs_occasion(sc, item["desc"], tags.next(), item)
    occ = sc.push("rs_after_abort", desc, rows=rows, expect_reason=0)
    sc.send_occasion(occ)
    return 0


def scenario_rs_abort_sweep(sc, case):
    """Aborts of a restricted-set occasion at a sweep of delays, another occasion queued."""
    sc.setup(ring_size=256)
    tags = Tags(case.get("first_tag", 0x10))
    item = case["target"]
    kinds = case.get("queued", [{}])
    sweep = case["sweep"]
    delays = list(range(sweep["first"], sweep["last"] + 1, sweep["step"]))
    print(f"abort delays after the last beat {delays[0]} to {delays[-1]} by {sweep['step']}")
    for mark, delay in enumerate(delays):
        sc.wait_reports(len(sc.block.entries))
        desc, rows = rs_occasion(sc, item["desc"], tags.next(), item)
        target = sc.push("rs_sweep_target", desc, rows=rows, expect_reason=0)
        queued = kinds[mark % len(kinds)]
        if queued.get("restricted", False):
            desc, rows = rs_occasion(sc, queued.get("desc", item["desc"]), tags.next(), item)
            nxt = sc.push("queued_restricted", desc, rows=rows, expect_reason=0)
        else:
            desc = build_desc(sc, dict(RS_QUEUED, **queued.get("desc", {})), tags.next())
            nxt = sc.push("queued_unrestricted", desc, random_signal(sc.rng, desc, 10.0, ues=1),
                          expect_reason=0)
        sc.send(sc.beats_of(target, "natural"), gap_max=0, mark=mark)
        sc.send_occasion(nxt)
        sc.wait_source(mark)
        sc.wait(delay)
        if delay >= sweep.get("either_from", delay + 1):
            sc.abort_either(target, target.desc.tag)
        else:
            sc.abort(target.desc.tag)
    return 0


def scenario_rs_reset(sc, case):
    """Reset in the root walk of a restricted-set occasion, an unrestricted one half received."""
    sc.setup(ring_size=256)
    tags = Tags(0xD0)
    item = case["target"]
    desc, rows = rs_occasion(sc, item["desc"], tags.next(), item)
    occ = sc.push("rs_before_reset", desc, rows=rows, expect_reason=0)
    sc.send_occasion(occ)
    sc.wait_reports(len(sc.block.entries))
    kept = len(sc.block.entries)

    for mark, point in enumerate(case["points"]):
        desc, rows = rs_occasion(sc, item["desc"], tags.next(), item)
        delay = rs_abort_delays(sc, desc, [point])[0]
        print(f"reset {delay} cycles after the last beat")
        target = sc.push("rs_reset_target", desc, rows=rows, expect_reason=0)
        desc = build_desc(sc, RS_QUEUED, tags.next())
        nxt = sc.push("queued_unrestricted", desc, random_signal(sc.rng, desc, 10.0, ues=1),
                      expect_reason=0)
        sc.send(sc.beats_of(target, "random"), gap_max=0, mark=mark)
        beats = sc.beats_of(nxt, "natural")
        sc.send(beats[:len(beats) // 2])
        sc.wait_source(mark)
        sc.wait(delay)
        sc.reset(keep=kept)
        kept = 0

        # both sets after the reset
        sc.setup(ring_size=128, ring_base=0x8000_8000 + 0x4000 * mark)
        desc, rows = rs_occasion(sc, item["desc"], tags.next(), item)
        occ = sc.push("rs_after_reset", desc, rows=rows, expect_reason=0)
        desc = build_desc(sc, RS_QUEUED, tags.next())
        nxt = sc.push("unrestricted_after_reset", desc,
                      random_signal(sc.rng, desc, 10.0, ues=2), expect_reason=0)
        sc.send_occasion(occ)
        sc.send_occasion(nxt)
        sc.wait_reports(len(sc.block.entries))
        kept = len(sc.block.entries)
    return 0


def scenario_rs_time(sc, case):
    """Latency of lone restricted-set occasions against the estimate of the processing time."""
    sc.setup(ring_size=1024)
    tags = Tags(0xE0)
    for item in case["occasions"]:
        sc.wait_reports(len(sc.block.entries))
        desc, rows = rs_occasion(sc, item["desc"], tags.next(), item)
        result = lm.process_packet(desc, rows)
        attempts = 2 if result.flags & lm.FLAG_RETRY else 1
        records = 1 + len(result.detections)
        times = lm.phase_times(desc, sc.num_streams, rs_lanes(sc), attempts, records)
        bound = sum(times.values())
        walked, searched, short = lm.root_walk(desc)
        print(f"tag {desc.tag}: {desc.streams} streams, {desc.symbols} symbols, "
              f"{len(walked)} roots walked, {searched} zones, {records} records, "
              f"limit {bound} cycles")
        print("phases " + ", ".join(f"{name} {cycles}" for name, cycles in times.items()))
        sc.host.append(f"LATLIMIT {len(sc.block.entries)} {bound}")
        occ = sc.push("rs_time", desc, rows=rows, expect_reason=0)
        sc.send(sc.beats_of(occ, "natural"), gap_max=0)
    sc.wait_reports(len(sc.block.entries))
    return 0


# ----------------------------------------------------------------------------
# Beam-domain front end
# ----------------------------------------------------------------------------

BEAM_SPEC = dict(symbols=2, roots=[25], ncs=13, shifts=8, preambles=8)
BEAM_B4 = dict(symbols=12, roots=[1, 2, 137, 138], ncs=8, shifts=16, preambles=64)
BEAM_LIMIT_REASON = 14
ACCEPT_PAIR = 120_000


def beam_count(sc, case, key="beams"):
    """Beam count of a case entry, "full" or a number limited to the build."""
    beams = case.get(key, "full")
    return sc.num_streams if beams == "full" else min(int(beams), sc.num_streams)


def beam_signal(sc, desc, users=2, interferer_db=15.0, port_gain_db=0.0, noise_rms=2.0 ** 10,
                freq_error=0.0):
    """Users inside the served sector and one interferer on the port array."""
    rng = sc.rng
    array = bm.planar_array(desc.ports)
    found = []
    for _ in range(users):
        shifts = desc.shifts
        if desc.cs_set != lm.CS_UNRESTRICTED:
            shifts = len(lm.shift_plan(lm.shift_distance(desc.roots[0])[0], desc.ncs,
                                       desc.cs_set))
        found.append(bm.BeamUser(root_entry=int(rng.integers(0, len(desc.roots)))
                                 if desc.cs_set == lm.CS_UNRESTRICTED else 0,
                                 shift=int(rng.integers(0, max(1, shifts))),
                                 delay=float(rng.uniform(0.5, max(1.0, desc.ncs_eff - 2.0))),
                                 snr_db=float(rng.uniform(-22.0, -10.0)),
                                 azimuth=float(rng.uniform(-25.0, 25.0)),
                                 elevation=float(rng.uniform(-8.0, 8.0)),
                                 freq_error=freq_error))
    intfs = []
    if interferer_db is not None:
        intfs.append(bm.BeamInterferer(inr_db=interferer_db,
                                       azimuth=float(rng.uniform(-50.0, 50.0)),
                                       elevation=float(rng.uniform(-10.0, 10.0))))
    return bm.BeamSignal(array=array, users=found, interferers=intfs, noise_rms=noise_rms,
                         port_gain_db=port_gain_db)


def beam_weights_for(sc, desc, azimuth=0.0, elevation=0.0):
    return bm.sector_weights(bm.planar_array(desc.ports), desc.streams, azimuth, elevation)


def beam_push(sc, name, desc, signal=None, rows=None, expect_reason=0):
    """Push a beam-mode descriptor whose weight set was written before."""
    if rows is None and expect_reason == 0:
        rows = bm.make_port_rows(sc.rng, desc, signal or beam_signal(sc, desc))
    return sc.push(name, desc, rows=rows, expect_reason=expect_reason)


def beam_direct(sc, tags, name="direct", **kw):
    """A short direct-mode occasion, its TUSER port bits set at random."""
    spec = dict(streams=min(4, sc.num_streams), symbols=2, roots=[11], ncs=17, shifts=8)
    spec.update(kw)
    desc = build_desc(sc, spec, tags.next())
    return sc.push(name, desc, random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)


def direct_beats(sc, occ, order="random"):
    """Beats of a direct-mode occasion with TUSER[21:20] drawn, which direct mode ignores."""
    beats = sc.beats_of(occ, order)
    for beat in beats:
        beat[1] |= int(sc.rng.integers(0, 4)) << 20
    return beats


def spread_exponents(sc, desc, rows, saturate_port=None):
    """Move the TUSER exponents of every port to its own level over 0 to 15.

    Each port keeps the spread of its resource blocks and is shifted so that
    its lowest block exponent is the drawn level. A saturated port carries
    full-scale parts at exponent 15 in every other beat.
    """
    levels = sc.rng.permutation(np.arange(desc.ports) % 16)
    out = {}
    for (port, symbol), beats in rows.items():
        low = min(e for _, e in rows[(port, 0)])
        shifted = []
        for index, (data, e) in enumerate(beats):
            e = int(min(15, max(0, e - low + int(levels[port]))))
            if port == saturate_port:
                e = 15
                if index % 2 == 0:
                    data = (data & ~0xFFFF) | 0x7FFF
            shifted.append((data, e))
        out[(port, symbol)] = shifted
    return out


def beam_write_set(sc, wset, weights, ports):
    sc.write_weights(wset, weights, ports)
    sc.weight_read(st.REG_WSTATUS)


def beam_setup(sc, case, first_tag):
    """Tags, port and beam counts and a probe descriptor of a case, set 0 written."""
    ports = case.get("ports", 16)
    beams = beam_count(sc, case)
    probe = bm.beam_desc(sc.num_streams, 0, ports, beams, 0, **BEAM_SPEC)
    beam_write_set(sc, 0, beam_weights_for(sc, probe), ports)
    return Tags(first_tag), ports, beams, probe


def beam_serve_after(sc, name, tags, ports, beams, spec):
    """Set 0 serves an occasion with the weights the model holds, after every report."""
    sc.wait_reports(len(sc.block.entries))
    beam_check_written(sc)
    occ = beam_push(sc, name, bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **spec))
    sc.send_occasion(occ, gap_max=0)
    sc.wait_reports(len(sc.block.entries))
    assert occ.entry.result.status == lm.STATUS_OK


def beam_check_written(sc):
    for index in range(4):
        sc.weight_read(st.REG_WWRITTEN + 4 * index)


def beam_basic(sc, case):
    """Beam-mode occasions of one shape, sent whole in the order the case names."""
    tags = Tags(case.get("first_tag", 0x20))
    ports = case.get("ports", 64)
    beams = beam_count(sc, case)
    spec = dict(BEAM_B4 if case.get("b4") else BEAM_SPEC)
    spec.update(case.get("desc", {}))
    count = case.get("occasions", 1)
    probe = bm.beam_desc(sc.num_streams, 0, ports, beams, 0, **spec)
    for wset in range(min(2, count)):
        beam_write_set(sc, wset, beam_weights_for(sc, probe, 5.0 * wset), ports)
    beam_check_written(sc)
    for index in range(count):
        wset = index % 2
        desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, wset, **spec)
        sig = beam_signal(sc, desc, users=case.get("users", 2),
                          interferer_db=case.get("interferer_db", 15.0),
                          port_gain_db=case.get("port_gain_db", 0.0),
                          freq_error=case.get("freq_error", 0.0))
        rows = bm.make_port_rows(sc.rng, desc, sig)
        if case.get("spread"):
            rows = spread_exponents(sc, desc, rows, saturate_port=case.get("saturate_port"))
        occ = beam_push(sc, f"beam_{index}", desc, rows=rows)
        orders = case.get("orders", ["natural"])
        order = orders[index % len(orders)]
        sc.send(sc.beats_of(occ, order), gap_max=case.get("gap_max", 3))
        if case.get("drain", False):
            sc.wait_reports(len(sc.block.entries))
    sc.wait_reports(len(sc.block.entries))
    for entry in sc.block.entries:
        assert entry.result.status == lm.STATUS_OK, lm.STATUS_NAMES[entry.result.status]
        assert max(entry.result.debug["beam_exp"]) < lm.BEAM_EXP_MAX
    return case.get("latency_limit", 0)


def beam_errors(sc, case):
    """Malformed beam packets, each followed by an intact occasion."""
    tags, ports, beams, probe = beam_setup(sc, case, 0x40)
    row = probe.row_beats

    def beam_pair(corrupt_beats, direct_next):
        sc.wait_reports(len(sc.block.entries))
        desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **BEAM_SPEC)
        bad = beam_push(sc, "bad", desc)
        if direct_next:
            nxt = beam_direct(sc, tags, "next_direct")
        else:
            desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **BEAM_SPEC)
            nxt = beam_push(sc, "next_beam", desc)
        beats = sc.beats_of(bad, "random")
        beats = corrupt_beats(beats)
        sc.send(beats)
        if direct_next:
            sc.send(direct_beats(sc, nxt))
        else:
            sc.send_occasion(nxt)
        return bad

    def port_range(beats):
        # port P, the first port above the range, on the second row
        for beat in beats[row:2 * row]:
            beat[1] = (beat[1] & ~(0xF | (3 << 20))) | (ports & 0xF) | ((ports >> 4) << 20)
        return beats

    def port_high_range(beats):
        # the highest port index, 63
        for beat in beats[2 * row:3 * row]:
            beat[1] |= 0xF | (3 << 20)
        return beats

    def repeated(beats):
        # the symbol and port of the first row again as the third row
        first = beats[:row]
        for index, beat in enumerate(beats[2 * row:3 * row]):
            beat[1] = (beat[1] & ~0x3000FF) | (first[index][1] & 0x3000FF)
        return beats

    def cut_short(beats):
        del beats[row + 10:2 * row]
        return beats

    def mid_row(beats):
        # the next packet starts in the middle of a row
        del beats[3 * row + row // 2:]
        beats[-1][2] = 0
        return beats

    checks = [(port_range, True), (port_high_range, False), (repeated, True),
              (cut_short, False), (mid_row, True)]
    for kind in ("tlast_inside", "missing", "overrun", "range"):
        checks.append((lambda beats, kind=kind: corrupt(sc, kind, beats, row), False))
    for corrupt_beats, direct_next in checks:
        beam_pair(corrupt_beats, direct_next)
    sc.wait_reports(len(sc.block.entries))
    statuses = [lm.STATUS_NAMES[e.result.status] for e in sc.block.entries]
    assert statuses[0::2] == ["ROW_RANGE", "ROW_RANGE", "ROW_DUP", "ROW_LENGTH", "TRUNCATED",
                              "ROW_LENGTH", "ROWS_MISSING", "OVERRUN", "ROW_RANGE"], statuses
    assert set(statuses[1::2]) == {"OK"}, statuses
    sc.read(st.REG_IRQ_STATUS, st.IRQ_OCC_ERROR, st.IRQ_OCC_ERROR)
    sc.write(st.REG_IRQ_STATUS, 0xFF)
    sc.weight_read(st.REG_WSTATUS)
    return 0


def beam_hold(sc, beats, key):
    """Send beats, then hold the source until the host signals."""
    sc.send(beats)
    sc.source_mark(key)
    hold = sc.keys
    sc.keys += 1
    sc.source.append(f"H {hold}")
    return hold


def beam_abort(sc, case):
    """Abort of a beam occasion waiting, mid-packet and in processing, a direct one behind."""
    tags, ports, beams, probe = beam_setup(sc, case, 0x50)
    beam_write_set(sc, 1, beam_weights_for(sc, probe, -7.0), ports)

    # waiting, no beat yet
    target = beam_push(sc, "abort_waiting", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                          beams, 1, **BEAM_SPEC))
    sc.weight_read(st.REG_WSTATUS)
    nxt = beam_direct(sc, tags, "after_abort_waiting")
    sc.abort(target.desc.tag)
    sc.weight_read(st.REG_WSTATUS)
    sc.send(direct_beats(sc, nxt))
    sc.wait_reports(len(sc.block.entries))

    # mid-packet at several points of a row, the direct occasion queued
    for mark, cut in enumerate(case.get("cuts", [37, 200, 401])):
        target = beam_push(sc, "abort_open", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                          beams, 1, timeout=0, **BEAM_SPEC))
        nxt = beam_direct(sc, tags, "after_abort_open")
        beats = sc.beats_of(target, "random")
        hold = beam_hold(sc, beats[:cut], 10 + mark)
        sc.wait_source(10 + mark)
        sc.wait(int(sc.rng.integers(0, 8)))
        sc.abort(target.desc.tag)
        # the set is free again, so it can be rewritten before the next push
        beam_write_set(sc, 1, beam_weights_for(sc, probe, 3.0 * mark), ports)
        sc.host.append(f"SIGNAL {hold}")
        sc.send(beats[cut:])
        sc.send(direct_beats(sc, nxt))
        sc.wait_reports(len(sc.block.entries))

    # in processing, right after the last beat
    target = beam_push(sc, "abort_processing", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                             beams, 0, **BEAM_SPEC))
    nxt = beam_direct(sc, tags, "after_abort_processing")
    sc.send_occasion(target)
    sc.source_mark(20)
    sc.send(direct_beats(sc, nxt))
    sc.wait_source(20)
    sc.wait(case.get("processing_delay", 100))
    sc.abort(target.desc.tag)
    sc.wait_reports(len(sc.block.entries))
    sc.weight_read(st.REG_WSTATUS)

    # the aborted set forms the next occasion with its new weights
    desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 1, **BEAM_SPEC)
    occ = beam_push(sc, "after_aborts", desc)
    sc.send_occasion(occ)
    return 0


def beam_reset(sc, case):
    """Reset behind a received beam packet and inside an open one, a direct occasion queued."""
    tags, ports, beams, probe = beam_setup(sc, case, 0x60)

    # reset once the first report is in, the next beam packet sent
    first = beam_push(sc, "before_reset", bm.beam_desc(sc.num_streams, tags.next(), ports, beams,
                                                        0, **BEAM_SPEC))
    sc.send_occasion(first)
    target = beam_push(sc, "cut_by_reset", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                         beams, 0, **BEAM_SPEC))
    beam_direct(sc, tags, "queued_direct")
    beats = sc.beats_of(target, "random")
    sc.send(beats[:len(beats) // 2])
    sc.source_mark(1)
    sc.send(beats[len(beats) // 2:])
    sc.wait_reports(1)
    sc.wait_source(1)
    sc.reset(keep=1)

    # every weight flag, ready bit and the address are cleared
    sc.setup(ring_size=256, ring_base=0x8000_4000)
    sc.read(st.REG_WSTATUS, 0)
    sc.read(st.REG_WADDR, 0)
    beam_check_written(sc)
    desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **BEAM_SPEC)
    sc.push("not_ready_after_reset", desc, expect_reason=BEAM_LIMIT_REASON)
    sc.weight_write(st.REG_WADDR, 0)
    sc.weight_read(st.REG_WDATA)
    beam_write_set(sc, 0, beam_weights_for(sc, probe, 9.0), ports)
    beam_check_written(sc)
    nxt = beam_direct(sc, tags, "after_reset_direct")
    occ = beam_push(sc, "after_reset_beam", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                          beams, 0, **BEAM_SPEC))
    sc.send(direct_beats(sc, nxt))
    sc.send_occasion(occ)

    # reset inside a beam packet that streams without a pause, a direct occasion queued
    sc.wait_reports(len(sc.block.entries))
    kept = len(sc.block.entries)
    target = beam_push(sc, "open_at_reset", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                          beams, 0, **BEAM_SPEC))
    queued = beam_direct(sc, tags, "queued_behind_open")
    sc.read(st.REG_STATUS, sc.block.queued() << 4, STATUS_QUEUE_COUNT)
    sc.weight_read(st.REG_WSTATUS)
    beats = sc.beats_of(target, "random")
    cut = int(sc.rng.integers(len(beats) // 4, len(beats) // 2))
    sc.send(beats[:cut], gap_max=0)
    sc.source_mark(2)
    sc.send(beats[cut:], gap_max=0)
    sc.wait_source(2)
    # STATUS read in the first cycle after reset shows the queue empty and idle
    sc.reset(keep=kept, mode=3, open_beats=cut)

    sc.setup(ring_size=128, ring_base=0x8000_8000)
    sc.weight_read(st.REG_WSTATUS)
    sc.read(st.REG_WADDR, sc.block.weight_read(st.REG_WADDR))
    beam_check_written(sc)
    sc.read(st.REG_DISCARDS, sc.block.discards)
    sc.read(st.REG_IRQ_STATUS, 0)

    # the rest of the cut packet finds no descriptor and is discarded
    sc.sync()
    sc.send(beats[cut:], gap_max=0)
    sc.source_mark(3)
    sc.wait_source(3)
    sc.read(st.REG_DISCARDS, sc.block.discards)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_DISCARD, st.IRQ_DISCARD)
    sc.write(st.REG_IRQ_STATUS, 0xFF)

    # fresh occasions under the tags of the two that the reset removed
    beam_write_set(sc, 0, beam_weights_for(sc, probe, -6.0), ports)
    beam_check_written(sc)
    occ = beam_push(sc, "fresh_beam", bm.beam_desc(sc.num_streams, target.desc.tag, ports, beams,
                                                    0, **BEAM_SPEC))
    nxt = beam_direct(sc, Tags(queued.desc.tag), "fresh_direct")
    sc.send_occasion(occ)
    sc.send(direct_beats(sc, nxt))
    sc.wait_reports(len(sc.block.entries))
    assert sc.block.discards == 1
    for entry in sc.block.entries:
        assert entry.result.status == lm.STATUS_OK, lm.STATUS_NAMES[entry.result.status]
    return 0


def beam_alternate(sc, case):
    """Back-to-back occasions alternating direct and beam mode, both sets in use."""
    tags, ports, beams, probe = beam_setup(sc, case, 0x70)
    beam_write_set(sc, 1, beam_weights_for(sc, probe, 12.0, 4.0), ports)
    occs = []
    for index in range(case.get("occasions", 8)):
        if index % 2:
            desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, (index // 2) % 2,
                                **BEAM_SPEC)
            occs.append(beam_push(sc, "alternate_beam", desc))
        else:
            occs.append(beam_direct(sc, tags, "alternate_direct",
                                    streams="full" if index % 4 == 0 else 2))
    for occ in occs:
        if occ.desc.ports_log2:
            sc.send(sc.beats_of(occ, "random"), gap_max=0)
        else:
            sc.send(direct_beats(sc, occ), gap_max=0)
    return 0


def beam_push_then_write(sc, desc, expect_reason, value=0x12345678):
    """Push followed by a WDATA write with no idle cycle between them."""
    sc.write_descriptor(desc)
    sc.host.append("PAUSE")
    sc.host.append("B2B 100")
    sc.write(st.REG_CMD, 1)
    reason, entry = sc.block.push(desc, sc.root_written)
    assert reason == expect_reason, (reason, expect_reason)
    error = sc.weight_write(st.REG_WDATA, value)
    assert error, "the write after a push naming its set must be refused"
    sc.host.append("B2B 30")
    sc.host.append("RINGGO")
    result = (1 if reason == 0 else 0) | (reason << 4) | ((desc.tag & 0xFF) << 8)
    sc.read(st.REG_PUSH_RESULT, result, 0xFFFF)
    sc.block.push_result_seen()
    if reason == 0:
        sc.root_written = [False] * 64
        sc.sync()
    return st.Occasion("pushed", desc, None, entry)


def beam_rewrite(sc, case):
    """Weight rewrites between occasions against the lock of each set."""
    tags, ports, beams, probe = beam_setup(sc, case, 0x80)
    beam_write_set(sc, 1, beam_weights_for(sc, probe, -10.0), ports)

    # accepted push, then a write to its set with no idle cycle
    sc.weight_write(st.REG_WADDR, 0x013)
    desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **BEAM_SPEC)
    occ = beam_push_then_write(sc, desc, 0)
    occ.rows = bm.make_port_rows(sc.rng, desc, beam_signal(sc, desc))
    sc.read(st.REG_WADDR, 0x013)
    sc.weight_read(st.REG_WSTATUS)

    # the other set is rewritten while the occasion waits and runs
    beam_write_set(sc, 1, beam_weights_for(sc, probe, 20.0, -5.0), ports)
    sc.send_occasion(occ)
    second = beam_push(sc, "second_on_set0", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                           beams, 0, timeout=0, **BEAM_SPEC))
    # the last row of the second packet waits until the first report is read
    beats = sc.beats_of(second, "random")
    held = probe.row_beats
    hold = beam_hold(sc, beats[:-held], 30)

    # the first report commits while the second holds set 0, which stays locked
    sc.wait_reports(len(sc.block.entries) - 1)
    sc.weight_read(st.REG_WSTATUS)
    sc.weight_write(st.REG_WADDR, 0)
    assert sc.weight_write(st.REG_WDATA, 0x00010001)
    sc.read(st.REG_WADDR, 0)
    sc.host.append(f"SIGNAL {hold}")
    sc.send(beats[-held:])
    sc.wait_reports(len(sc.block.entries))
    sc.weight_read(st.REG_WSTATUS)

    # refused beam push (ports below beams, or set 1 not ready), then a write with no idle cycle
    sc.weight_write(st.REG_WADDR, 0x400)
    sc.weight_write(st.REG_WDATA, 0x7FFF8000)
    desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 1, **BEAM_SPEC)
    beam_push_then_write(sc, desc, BEAM_LIMIT_REASON)
    sc.read(st.REG_WADDR, 0x401)
    sc.read(st.REG_WSTATUS, 0x1)

    # rewritten set 1 forms the next occasion, set 0 rewritten in part
    beam_write_set(sc, 1, beam_weights_for(sc, probe, -20.0, 3.0), ports)
    sc.weight_write(st.REG_WADDR, 0)
    for beam in range(sc.num_streams):
        sc.weight_write(st.REG_WDATA, lm.weight_word((-32768 if beam % 2 else 32767, beam * 1000)))
    sc.weight_write(st.REG_WCMD, 1)
    for wset in (1, 0):
        desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, wset, **BEAM_SPEC)
        occ = beam_push(sc, f"rewritten_{wset}", desc)
        sc.send_occasion(occ)
    sc.wait_reports(len(sc.block.entries))
    sc.weight_write(st.REG_WADDR, 0)
    for _ in range(2 * sc.num_streams):
        sc.weight_read(st.REG_WDATA)
    sc.read(st.REG_WADDR, sc.block.weights.waddr)
    return 0


def beam_notready(sc, case):
    """Pushes naming a set that is not ready, and the other BEAM refusals."""
    tags = Tags(0x90)
    ports = case.get("ports", 16)
    beams = beam_count(sc, case)
    probe = bm.beam_desc(sc.num_streams, 0, ports, beams, 0, **BEAM_SPEC)
    for wset in (0, 1):
        desc = bm.beam_desc(sc.num_streams, tags.value, ports, beams, wset, **BEAM_SPEC)
        sc.push("never_ready", desc, expect_reason=BEAM_LIMIT_REASON)

    # a set declared ready with ports 0 to 5 written, the rest reads zero
    sc.weight_write(st.REG_WADDR, 0)
    weights = beam_weights_for(sc, probe)
    for port in range(6):
        for beam in range(sc.num_streams):
            weight = weights[beam][port] if beam < beams else (0, 0)
            sc.weight_write(st.REG_WDATA, lm.weight_word(weight))
    # a partly written port (beams 0 to 1) is not stored
    sc.weight_write(st.REG_WDATA, 0x11112222)
    sc.weight_write(st.REG_WDATA, 0x33334444)
    sc.read(st.REG_WSTATUS, 0)
    sc.weight_write(st.REG_WCMD, 1)
    sc.read(st.REG_WSTATUS, 1)
    beam_check_written(sc)
    sc.weight_write(st.REG_WADDR, 6 << 4)
    sc.weight_read(st.REG_WDATA)
    desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **BEAM_SPEC)
    occ = beam_push(sc, "partial_set", desc)
    sc.send_occasion(occ)
    sc.wait_reports(len(sc.block.entries))

    # one WDATA write clears the ready bit of its set only
    sc.weight_write(st.REG_WCMD, 2)
    sc.weight_write(st.REG_WADDR, 0x400 | (3 << 4))
    sc.weight_write(st.REG_WDATA, 0x00000001)
    sc.read(st.REG_WSTATUS, 0x1)
    desc = bm.beam_desc(sc.num_streams, tags.value, ports, beams, 1, **BEAM_SPEC)
    sc.push("rewriting", desc, expect_reason=BEAM_LIMIT_REASON)

    # fewer ports than beams, and a port count above 64
    if beams > 2:
        desc = bm.beam_desc(sc.num_streams, tags.value, 2, beams, 0, **BEAM_SPEC)
        sc.push("few_ports", desc, expect_reason=BEAM_LIMIT_REASON)
    desc = bm.beam_desc(sc.num_streams, tags.value, 64, beams, 0, **BEAM_SPEC)
    desc.ports_log2 = 7
    sc.push("ports_log2_7", desc, expect_reason=BEAM_LIMIT_REASON)
    # an earlier reason wins over BEAM
    desc = bm.beam_desc(sc.num_streams, tags.value, ports, beams, 1, **BEAM_SPEC)
    desc.kbar = 9
    sc.push("kbar_first", desc, expect_reason=3)
    # direct mode ignores WSET and the ready bits
    desc = build_desc(sc, dict(streams=2, symbols=2, roots=[11], ncs=17, shifts=8), tags.next())
    desc.wset = 1
    occ = sc.push("direct_wset", desc, random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)
    sc.send(direct_beats(sc, occ))

    # WCMD sets the ready bit again, the set then serves a push
    sc.weight_write(st.REG_WCMD, 2)
    sc.read(st.REG_WSTATUS, 0x3)
    desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 1, **BEAM_SPEC)
    occ = beam_push(sc, "ready_again", desc)
    sc.send_occasion(occ)
    return 0


def beam_timeout(sc, case):
    """TIMEOUT of 1 and 2 from a source that never pauses, and real gaps."""
    tags, ports, beams, probe = beam_setup(sc, case, 0xA0)
    for timeout in (1, 2):
        desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, timeout=timeout,
                            **BEAM_SPEC)
        occ = beam_push(sc, f"timeout_{timeout}", desc)
        sc.send(sc.beats_of(occ, "random"), gap_max=0)
    timeout = case.get("timeout", 64)
    quiet, certain = lm.beam_gap_bounds(timeout)
    for gap, name in ((quiet, "quiet_gap"), (certain, "timed_out"), (3 * certain, "long_gap")):
        desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, timeout=timeout,
                            **BEAM_SPEC)
        occ = beam_push(sc, name, desc)
        nxt = beam_direct(sc, tags, f"after_{name}")
        beats = sc.beats_of(occ, "random")
        cut = int(sc.rng.integers(40, len(beats) - 40))
        sc.send(beats[:cut], gap_max=0)
        sc.source_gap(gap)
        sc.send(beats[cut:], gap_max=0)
        sc.send(direct_beats(sc, nxt))
    sc.wait_reports(len(sc.block.entries))
    statuses = [lm.STATUS_NAMES[e.result.status] for e in sc.block.entries]
    assert statuses == ["OK", "OK", "OK", "OK", "TIMEOUT", "OK", "TIMEOUT", "OK"], statuses
    return 0


def beam_gates(sc, case):
    """A beam packet ending at TLAST with no traffic after it, with idle gaps around it."""
    tags, ports, beams, probe = beam_setup(sc, case, 0xB0)
    for index in range(case.get("occasions", 2)):
        desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **BEAM_SPEC)
        occ = beam_push(sc, "alone", desc)
        sc.send(sc.beats_of(occ, "random"), gap_max=0)
        sc.source_gap(2000)
        sc.wait_reports(len(sc.block.entries))
        sc.host.append("WAITIDLE")
    return 0


def beam_after_reset(sc, case):
    """A beam push straight after reset, the first weight written in its first cycle."""
    tags = Tags(0xC0)
    ports = case.get("ports", 16)
    beams = beam_count(sc, case)
    probe = bm.beam_desc(sc.num_streams, 0, ports, beams, 0, **BEAM_SPEC)
    weights = beam_weights_for(sc, probe, -4.0)

    # a WDATA read in the first cycle after reset returns zero and moves WADDR on
    reset_with_mode(sc, 5)
    sc.block.weight_read(st.REG_WDATA)
    sc.read(st.REG_WADDR, 1)

    # the weight of beam 0 of port 0 written in the first cycle after reset
    reset_with_mode(sc, 4)
    assert not sc.block.weight_write(st.REG_WDATA, RESET_WEIGHT)
    for port in range(ports):
        for beam in range(sc.num_streams):
            if port == 0 and beam == 0:
                continue
            weight = weights[beam][port] if beam < beams else (0, 0)
            sc.weight_write(st.REG_WDATA, lm.weight_word(weight))
    sc.weight_write(st.REG_WCMD, 1)
    sc.setup(ring_size=128)
    desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **BEAM_SPEC)
    occ = beam_push(sc, "after_reset", desc)
    sc.send_occasion(occ)
    sc.wait_reports(len(sc.block.entries))
    sc.weight_write(st.REG_WADDR, 0)
    sc.weight_read(st.REG_WDATA)
    return 0


RESET_WEIGHT = 0x7FFF8001


def reset_with_mode(sc, mode):
    """Reset with the first transfer of the testbench's mode: 4 writes WDATA, 5 reads it."""
    sc.reset(keep=len(sc.block.entries))
    assert sc.host[-1] == "RESET 20"
    sc.host[-1] = f"RESET 20 {mode}"


def beam_power(sc, case):
    """Domain enables between beam occasions and while the host rewrites a weight set."""
    tags, ports, beams, probe = beam_setup(sc, case, 0xD0)
    # neither datapath nor any processing unit may wake for a weight access
    rewrite_mask = sum(1 << d for d in POWER_REWRITE)
    for index in range(2):
        desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, index, **BEAM_SPEC)
        if index:
            beam_write_set(sc, 1, beam_weights_for(sc, probe, 15.0), ports)
        occ = beam_push(sc, "power", desc)
        sc.send_occasion(occ)
        sc.wait_reports(len(sc.block.entries))
        sc.host.append("PAUSE")
        sc.host.append("WAITIDLE")
        sc.host.append(f"POWER 1 0 idle_{index}")
        sc.wait(500)
        sc.host.append(f"POWER 0 0 idle_{index}")
        sc.host.append(f"POWER 1 {rewrite_mask:x} rewrite_{index}")
        sc.write_weights(1 - index, beam_weights_for(sc, probe, -15.0 * index), ports)
        sc.weight_write(st.REG_WADDR, (1 - index) << 10)
        for _ in range(4):
            sc.weight_read(st.REG_WDATA)
        sc.weight_read(st.REG_WSTATUS)
        sc.weight_read(st.REG_WWRITTEN + 8 * (1 - index))
        sc.host.append(f"POWER 0 0 rewrite_{index}")
        sc.host.append("RINGGO")
    return 0


# weight access only, so neither the register bank nor the report writer
POWER_REWRITE = (12,)


def beam_pair(sc, case):
    """Back-to-back B4 pairs at 64 ports from a source that never pauses."""
    tags = Tags(1)
    beams = beam_count(sc, case)
    probe = bm.beam_desc(sc.num_streams, 0, 64, beams, 0, **BEAM_B4)
    beam_write_set(sc, 0, beam_weights_for(sc, probe), 64)
    period = case["period"]
    for pair in range(case["pairs"]):
        sc.host.append(f"AT {pair * period + 10000}")
        occs = []
        for _ in range(2):
            desc = bm.beam_desc(sc.num_streams, tags.next(), 64, beams, 0, **BEAM_B4)
            sig = beam_signal(sc, desc, users=2, interferer_db=20.0)
            occs.append(beam_push(sc, "pair", desc, sig))
        for occ in occs:
            sc.send(sc.beats_of(occ, "natural"), gap_max=0)
        sc.host.append(f"ACCEPT {2 * pair} {2 * pair + 1} {case.get('accept_limit', ACCEPT_PAIR)}")

    # the last pair must also be accepted before its slot ends
    sc.host.append(f"AT {case['pairs'] * period + 10000}")
    return case["latency_limit"]


# ----------------------------------------------------------------------------
# Weight writes around the release of a lock
# ----------------------------------------------------------------------------

LOCK_KINDS = {"commit": 0, "drop": 1, "abort": 2, "push": 3}

# A refused push is locked from its access phase, a cycle in which only the
# push itself is on the bus, so no write can land before its release.
LOCK_NEED = {"push": (0, 1, 1)}


def lock_port_words(sc, wset, port, beams, weights):
    """Words of one port, beams outside the occasion set to a pattern of their own."""
    words = []
    for beam in range(sc.num_streams):
        if beam < beams:
            words.append(lm.weight_word(weights[beam][port]))
        else:
            words.append(lm.weight_word((1000 + 300 * beam + wset, -2000 - 7 * beam)))
    return words


def lock_store_port(sc, wset, port, words, ready):
    sc.weight_write(st.REG_WADDR, (wset << 10) | (port << 4))
    for word in words:
        assert not sc.weight_write(st.REG_WDATA, word)
    if ready:
        sc.weight_write(st.REG_WCMD, 1 << wset)


def lock_written_beats(sc, entry):
    """Report records written up to and including the report of entry."""
    total = 0
    for other, records in sc.block.reports():
        total += len(records)
        if other is entry:
            return total
    raise AssertionError("entry has no report")


def lock_sweep_write(sc, kind, key, offset, wset, port, words, value, ready):
    """One timed WDATA write; the testbench judges it, so the model takes it as neither.

    Either outcome leaves WADDR at the next port after the read-back, and the
    port is stored again once the lock is gone, so the model agrees with the
    block whatever the write's PSLVERR was.
    """
    target = (wset << 10) | (port << 4) | (sc.num_streams - 1)
    sc.weight_write(st.REG_WADDR, target)
    sc.host.append(f"LOCK {LOCK_KINDS[kind]} {key:x} {offset} {wset} {target:x} {value:08x} "
                   f"{words[-1]:08x} {words[0]:08x} {int(ready)}")
    return target


def lock_read_back(sc, target):
    regs = sc.block.weights
    regs.write_waddr(target & ~0xF)
    regs.read_wdata()
    regs.write_waddr(target)
    regs.read_wdata()


def beam_lock_release(sc, case):
    """Weight writes swept over the cycles around each timed release of a set's lock."""
    tags, ports, beams, probe = beam_setup(sc, case, 0xC8)
    port = case.get("port", 5)
    weights = beam_weights_for(sc, probe)
    words = lock_port_words(sc, 0, port, beams, weights)
    lock_store_port(sc, 0, port, words, ready=True)
    spare = lock_port_words(sc, 1, port, 0, weights)
    lock_store_port(sc, 1, port, spare, ready=False)
    spec = dict(BEAM_SPEC, timeout=0)
    row = probe.row_beats
    sweeps = case["sweeps"]

    for kind, (first, last) in sweeps.items():
        for offset in range(first, last + 1):
            sc.wait_reports(len(sc.block.entries))
            sc.write(st.REG_IRQ_STATUS, 0xFF)
            value = lm.weight_word((-3000 - 64 * offset, 2500 + LOCK_KINDS[kind]))
            if kind in LOCK_EVENTS:
                lock_event_occasion(sc, case, kind, offset, tags, port, words, value)
                continue

            if kind == "push":
                # set 1 is never declared ready, so the push is refused with BEAM
                desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 1, **spec)
                sc.write_descriptor(desc)
                reason, _ = sc.block.push(desc, sc.root_written)
                assert reason == BEAM_LIMIT_REASON, reason
                result = (reason << 4) | (desc.tag << 8)
                target = lock_sweep_write(sc, kind, result, offset, 1, port, spare, value, False)
                sc.block.push_result_seen()
                lock_read_back(sc, target)
                lock_store_port(sc, 1, port, spare, ready=False)
                continue

            desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **spec)
            occ = beam_push(sc, f"lock_{kind}", desc)
            if kind == "commit":
                sc.send_occasion(occ, gap_max=0)
                key = lock_written_beats(sc, occ.entry)
            elif kind == "drop":
                # TLAST at the end of a row with two rows missing
                beats = sc.beats_of(occ, "random")[:-2 * row]
                beats[-1][2] = 1
                sc.send(beats, gap_max=0)
                key = sc.block.tlast_count
            else:
                key = desc.tag
            target = lock_sweep_write(sc, kind, key, offset, 0, port, words, value, True)
            if kind == "abort":
                assert sc.block.abort(desc.tag) is occ.entry
            lock_read_back(sc, target)
            sc.wait_reports(len(sc.block.entries))
            lock_store_port(sc, 0, port, words, ready=True)

        before, at, after = LOCK_NEED.get(kind, (1, 1, 1))
        sc.host.append(f"LOCKCHECK {LOCK_KINDS[kind]} {before} {at} {after}")

    # both sets serve an occasion with the weights the model holds
    sc.wait_reports(len(sc.block.entries))
    beam_check_written(sc)
    occ = beam_push(sc, "lock_after_set0", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                          beams, 0, **spec))
    sc.send_occasion(occ)
    sc.weight_write(st.REG_WCMD, 2)
    occ = beam_push(sc, "lock_after_set1", bm.beam_desc(sc.num_streams, tags.next(), ports,
                                                          beams, 1, **spec))
    sc.send_occasion(occ)
    sc.wait_reports(len(sc.block.entries))
    for entry in sc.block.entries:
        if entry.desc.tag == occ.desc.tag:
            assert entry.result.status == lm.STATUS_OK
    return 0


# ----------------------------------------------------------------------------
# Beam exponent at its limit
# ----------------------------------------------------------------------------

# Every port carries the same full-scale QPSK row at TUSER exponent 15, so a
# beam of WRAP_FULL on every port adds 64 products of up to 65536 in phase and
# ends at word exponent 24. WRAP_HALF keeps a beam one step lower.
WRAP_FULL = (-32768, -32768)
WRAP_HALF = (-16384, -16384)
WRAP_MODULUS = 32


def wrap_port_rows(desc, delay=3.0):
    """QPSK preamble of the first root at full scale, equal on every port and symbol."""
    wave = st.zc_row(desc, desc.roots[0], 2 * desc.ncs_eff, delay)
    mant = np.zeros((desc.ports, desc.symbols, desc.row_beats * 4, 2), dtype=np.int64)
    mant[..., 0] = np.where(wave.real < 0, -32768, 32767)
    mant[..., 1] = np.where(wave.imag < 0, -32768, 32767)
    exps = np.full((desc.ports, desc.symbols, desc.row_beats // 3), 15)
    return bm.pack_port_rows(desc, mant, exps)


def beam_exp_wrap(sc, case):
    """Beams at stream exponent 24 with IRC bypass, in fallback and with IRC on."""
    tags = Tags(case.get("first_tag", 0x60))
    beams = sc.num_streams
    mixed = [[WRAP_FULL if b % 2 == 0 else WRAP_HALF] * lm.MAX_PORTS for b in range(beams)]
    equal = [[WRAP_FULL] * lm.MAX_PORTS for _ in range(beams)]
    beam_write_set(sc, 0, mixed, lm.MAX_PORTS)
    beam_write_set(sc, 1, equal, lm.MAX_PORTS)
    beam_check_written(sc)

    # Equal beams give an exactly singular covariance, so with no loading both
    # Cholesky attempts fail and the whitener falls back to the identity factor.
    plans = [("bypass", 0, dict(bypass=1), lm.FLAG_BYPASS),
             ("fallback", 1, dict(load=0, retry_load=0), lm.FLAG_FALLBACK),
             ("irc", 0, {}, 0)]
    sent = []
    for name, wset, fields, flag in plans:
        desc = bm.beam_desc(sc.num_streams, tags.next(), lm.MAX_PORTS, beams, wset,
                            **dict(BEAM_SPEC, **fields))
        occ = beam_push(sc, f"exp_wrap_{name}", desc, rows=wrap_port_rows(desc))
        sc.send(sc.beats_of(occ, "random"), gap_max=case.get("gap_max", 3))
        sent.append((name, occ, flag))
    sc.wait_reports(len(sc.block.entries))

    # The wrap is seen in the reports only while wrapped and unwrapped words
    # meet in one occasion, so the model must still place words on both sides.
    for name, occ, flag in sent:
        result = occ.entry.result
        assert result.status == lm.STATUS_OK, lm.STATUS_NAMES[result.status]
        beam_exp = result.debug["beam_exp"]
        print(f"exp_wrap {name}: E_b {beam_exp}, flags {result.flags:#04x}")
        assert max(beam_exp) == lm.BEAM_EXP_MAX, f"{name}: E_b {beam_exp}"
        assert result.flags & (lm.FLAG_BYPASS | lm.FLAG_FALLBACK) == flag, result.flags
        if flag:
            words = result.debug["word_exp"]
            print(f"exp_wrap {name}: whitened word exponents {words.min()} to {words.max()}")
            assert words.min() < WRAP_MODULUS <= words.max(), (words.min(), words.max())
    return 0


# ----------------------------------------------------------------------------
# Lock release at an abort in processing or of an open packet, and at drops
# ----------------------------------------------------------------------------

LOCK_EVENTS = {
    "processing":       (4,  lm.STATUS_ABORTED),
    "missing_data":     (5,  lm.STATUS_MISSING_DATA),
    "row_range":        (6,  lm.STATUS_ROW_RANGE),
    "row_length":       (7,  lm.STATUS_ROW_LENGTH),
    "row_length_tlast": (8,  lm.STATUS_ROW_LENGTH),
    "row_dup":          (9,  lm.STATUS_ROW_DUP),
    "overrun":          (10, lm.STATUS_OVERRUN),
    "truncated":        (11, lm.STATUS_TRUNCATED),
    "timeout":          (12, lm.STATUS_TIMEOUT),
    "open":             (13, lm.STATUS_ABORTED),
    "missing_pair":     (14, lm.STATUS_MISSING_DATA),
}
LOCK_KINDS.update({kind: code for kind, (code, _) in LOCK_EVENTS.items()})

LOCK_TIMEOUT = 8
LOCK_MARK    = 3000

# Source gap ahead of a failing beat that no beat of the occasion precedes,
# so that the sweep is already waiting for it.
LOCK_LEAD = 100

# Cycles from the last beat to an abort in processing, spread over the phases.
# The report of this occasion is committed about 1,590 cycles after its last
# beat in the large build and 1,820 in the small one, so the longest wait keeps
# a wide margin before the report starts.
PROCESSING_WAITS = (100, 250, 400, 550, 700, 850, 1000)


def lock_beats_sent(sc):
    """Beats since reset, which this scenario never asserts."""
    return sum(1 for line in sc.source if line.startswith("B "))


def lock_copy(beats, tlast=False):
    out = [list(beat) for beat in beats]
    for beat in out:
        beat[2] = 0
    if tlast:
        out[-1][2] = 1
    return out


def lock_out_of_range(desc, beats):
    """A row moved to the first port above the occasion's ports."""
    assert desc.ports < lm.MAX_PORTS, "a port above the occasion needs fewer than 64 ports"
    out = lock_copy(beats, tlast=True)
    for beat in out:
        beat[1] &= ~(0xF | (0x3 << 20))
        beat[1] |= (desc.ports & 0xF) | ((desc.ports >> 4) << 20)
    return out


def lock_malformed(desc, kind, beats, later):
    """Beats sent ahead of the failing beat, and the failing beat with the rest of the packet.

    The timeout has no failing beat. Its second part is the beat sent after the gap.
    """
    row = desc.row_beats
    cut = 3 * row
    middle = cut + row // 2
    if kind in ("missing_data", "missing_pair"):
        return [], later
    if kind == "truncated":
        return lock_copy(beats[:middle]), later
    if kind == "row_range":
        return lock_copy(beats[:cut]), lock_out_of_range(desc, beats[cut:cut + row])
    if kind == "row_length":
        return lock_copy(beats[:middle]), lock_copy(beats[cut + row:cut + 2 * row], tlast=True)
    if kind == "row_dup":
        return lock_copy(beats[:cut]), lock_copy(beats[:row], tlast=True)
    if kind == "overrun":
        return lock_copy(beats), lock_copy(beats[:row], tlast=True)
    return lock_copy(beats[:middle]), lock_copy(beats[middle:middle + 1], tlast=True)


def lock_event_occasion(sc, case, kind, offset, tags, port, words, value):
    """One beam occasion on set 0 that ends in an abort or in a drop at the ingress."""
    code, status = LOCK_EVENTS[kind]
    mark = LOCK_MARK + 64 * code + offset
    timeout = LOCK_TIMEOUT if kind == "timeout" else 0
    desc = bm.beam_desc(sc.num_streams, tags.next(), case.get("ports", 16), beam_count(sc, case),
                        0, **dict(BEAM_SPEC, timeout=timeout))
    occ = beam_push(sc, f"lock_{kind}", desc)
    skipped = [occ]
    if kind == "missing_pair":
        second = bm.beam_desc(sc.num_streams, tags.next(), case.get("ports", 16),
                              beam_count(sc, case), 0, **dict(BEAM_SPEC, timeout=0))
        skipped.append(beam_push(sc, f"lock_{kind}_second", second))

    # abort in processing
    if kind == "processing":
        sc.send(sc.beats_of(occ, "random"), gap_max=0)
        sc.source_mark(mark)
        sc.wait_source(mark)
        sc.wait(PROCESSING_WAITS[offset % len(PROCESSING_WAITS)])
        target = lock_sweep_write(sc, kind, desc.tag, offset, 0, port, words, value, True)
        assert sc.block.abort(desc.tag) is occ.entry

    # abort with the source held inside a row, the rest of the packet discarded
    elif kind == "open":
        beats = sc.beats_of(occ, "random")
        cut = 3 * desc.row_beats + desc.row_beats // 2
        hold = beam_hold(sc, beats[:cut], mark)
        sc.wait_source(mark)
        target = lock_sweep_write(sc, kind, desc.tag, offset, 0, port, words, value, True)
        assert sc.block.abort(desc.tag) is occ.entry
        sc.host.append(f"SIGNAL {hold}")
        sc.send(beats[cut:], gap_max=0)

    # drop at the ingress
    else:
        later = None
        if kind in ("missing_data", "missing_pair", "truncated"):
            later = direct_beats(sc, beam_direct(sc, tags, f"lock_{kind}_next"))
        before, after = lock_malformed(desc, kind, sc.beats_of(occ, "random"), later)
        sc.send(before, gap_max=0)
        beat = lock_beats_sent(sc)
        if kind == "timeout":
            # written from the last beat, judged from the expiry seen at the ports
            sc.source_gap(3 * lm.beam_gap_bounds(LOCK_TIMEOUT)[1])
            key = beat | (LOCK_TIMEOUT << 32)
        else:
            key = beat + 1
            if not before:
                sc.source_gap(LOCK_LEAD)
        sc.send(after, gap_max=0)
        target = lock_sweep_write(sc, kind, key, offset, 0, port, words, value, True)

    for dropped in skipped:
        result = dropped.entry.result.status
        assert result == status, (kind, lm.STATUS_NAMES[result])
    lock_read_back(sc, target)
    sc.wait_reports(len(sc.block.entries))
    lock_store_port(sc, 0, port, words, ready=True)


# ----------------------------------------------------------------------------
# Lock release at an abort near the judging cycle of a first beat
# ----------------------------------------------------------------------------

LOCK_KINDS["abort_judged"] = 15
LOCK_JUDGED_GROUP = 100


def lock_judged_group(offset, gap):
    """Sweep group of the testbench for an abort offset cycles from the judging cycle."""
    return LOCK_JUDGED_GROUP + 16 * gap + offset + 8


def beam_lock_abort(sc, case):
    """Aborts around the judging cycle of a held first beat, then a gap, then the rest of it.

    The offset is the access phase of the abort less the judging cycle, the
    cycle after the first beat is accepted. The gap counts cycles with TREADY
    high and TVALID low after that beat, as the TIMEOUT check does, so a gap
    of TIMEOUT would drop the occasion had the abort not removed it.
    """
    tags, ports, beams, probe = beam_setup(sc, case, 0xA0)
    port = case.get("port", 2)
    weights = beam_weights_for(sc, probe)
    words = lock_port_words(sc, 0, port, beams, weights)
    lock_store_port(sc, 0, port, words, ready=True)
    timeout = case["timeout"]
    spec = dict(BEAM_SPEC, timeout=timeout)
    first_offset, last_offset = case["aborts"]
    first_write, last_write = case["writes"]

    for gap in case["gaps"]:
        for offset in range(first_offset, last_offset + 1):
            for write in range(first_write, last_write + 1):
                sc.wait_reports(len(sc.block.entries))
                sc.write(st.REG_IRQ_STATUS, 0xFF)
                value = lm.weight_word((-2000 - 64 * write, 1500 + 16 * gap + offset))
                desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0, **spec)
                occ = beam_push(sc, "lock_abort_judged", desc)
                beats = sc.beats_of(occ, "random")
                hold = sc.keys
                sc.keys += 1
                sc.source.append(f"H {hold}")
                sc.send(beats[:1], gap_max=0)

                # the report is ABORTED whether the beat is matched first or not
                assert sc.block.abort(desc.tag) is occ.entry
                assert occ.entry.result.sat_beats == 0
                # Once the packet is closed TREADY can stay low, so the gap is
                # bounded by the length that always times out an open packet.
                sc.source.append(f"I {gap} {lm.beam_gap_bounds(gap)[1] if gap else 0}")
                mark = sc.keys
                sc.keys += 1
                sc.send(beats[1:], gap_max=0, mark=mark)

                key = desc.tag | (hold << 8) | ((offset + 8) << 24) | (gap << 32)
                target = lock_sweep_write(sc, "abort_judged", key, write, 0, port, words, value,
                                          True)
                lock_read_back(sc, target)

                # the report leaves before the discarded rest of the packet
                sc.wait_source(mark)
                sc.wait_reports(len(sc.block.entries))
                lock_store_port(sc, 0, port, words, ready=True)

    for gap in case["gaps"]:
        for offset in range(first_offset, last_offset + 1):
            sc.host.append(f"LOCKCHECK {lock_judged_group(offset, gap)} 1 1 1")

    beam_serve_after(sc, "lock_abort_after", tags, ports, beams, spec)
    return 0


# ----------------------------------------------------------------------------
# Lock release at a timeout counted while the first beat waits
# ----------------------------------------------------------------------------

LOCK_WAITS = {"wait_beam": 16, "wait_drop": 17, "wait_direct": 18}
LOCK_KINDS.update(LOCK_WAITS)

# Source gaps before the k-th beat from the end of the packet ahead: none, or
# a drain and then a gap that leaves the beam datapath one beat per three
# cycles with every register in front of it full
WAIT_PATTERNS = {"line": {}, "backlog": {10: 6, 9: 2}}

# TREADY is low in the cycle after a beam-mode beat, so the count starts a
# cycle later behind a beam packet
WAIT_PACE = {"wait_beam": 1, "wait_drop": 1, "wait_direct": 0}


def wait_ahead(sc, kind, tags, ports, pattern):
    """Occasion ahead of the held first beat and the beats that end without TLAST."""
    if kind == "wait_direct":
        occ = beam_direct(sc, tags, "held_ahead", timeout=0)
        beats = lock_copy(sc.beats_of(occ)[:lm.ROW_BEATS[0] + 10])
        return beats, {}
    desc = bm.beam_desc(sc.num_streams, tags.next(), ports, sc.num_streams, 1,
                        **dict(BEAM_SPEC, timeout=0))
    occ = beam_push(sc, "held_ahead", desc)
    beats = sc.beats_of(occ, "natural")
    cut = 3 * desc.row_beats + desc.row_beats // 2
    if kind == "wait_drop":
        # the last beat starts a row of the first port above the occasion
        beats = lock_copy(beats[:cut]) + lock_out_of_range(desc, beats[cut:cut + 1])
        beats[-1][2] = 0
    else:
        beats = lock_copy(beats[:cut])
    return beats, WAIT_PATTERNS[pattern]


def lock_wait_occasion(sc, case, kind, timeout, pattern, offset, tags, port, words, value):
    """A packet cut or dropped without TLAST, then the first beat on set 0, a gap and the rest."""
    ahead, gaps = wait_ahead(sc, kind, tags, case.get("ports", 16), pattern)
    desc = bm.beam_desc(sc.num_streams, tags.next(), 2, 1, 0,
                        **dict(BEAM_SPEC, symbols=1, timeout=timeout))
    occ = beam_push(sc, "held", desc, rows=bm.make_port_rows(sc.rng, desc))
    beats = sc.beats_of(occ, "natural")
    send_gaps_from_end(sc, ahead, gaps)
    sc.send(beats[:1], gap_max=0)
    beat = lock_beats_sent(sc)
    sc.source_gap(lm.beam_gap_bounds(timeout)[1])
    sc.send(beats[1:], gap_max=0)
    assert occ.entry.result.status == lm.STATUS_TIMEOUT, lm.STATUS_NAMES[occ.entry.result.status]

    # written from the held beat, judged from the expiry seen at the ports
    target = lock_sweep_write(sc, kind, beat | (timeout << 32), offset, 0, port, words, value,
                              True)
    lock_read_back(sc, target)
    sc.wait_reports(len(sc.block.entries))
    lock_store_port(sc, 0, port, words, ready=True)


# The queue of ingress results toward the detector holds four, and error
# results wait in it behind an occasion that is still being whitened.
RESULT_QUEUE = 4


def lock_wait_full(sc, case, tags, port, words):
    """A first beat held behind a drop whose result cannot leave the ingress.

    An occasion that is not yet whitened holds four drops in the result
    queue, a fifth in the result register of the ingress and a sixth, cut by
    the held beat as TRUNCATED, in the ingress itself. The held occasion on
    set 0 times out once it starts, and its set must be free by the commit
    of the sixth drop's report.
    """
    ahead = sc.push("full_ahead", build_desc(sc, dict(streams="full", symbols=4, roots=[1]),
                                             tags.next()), expect_reason=0)
    drops = []
    for _ in range(RESULT_QUEUE + 2):
        desc = bm.beam_desc(sc.num_streams, tags.next(), 2, 1, 1, **dict(BEAM_SPEC, symbols=1))
        drops.append(beam_push(sc, "full_drop", desc, rows=bm.make_port_rows(sc.rng, desc)))
    timeout = case["timeouts"][0]
    desc = bm.beam_desc(sc.num_streams, tags.next(), 2, 1, 0,
                        **dict(BEAM_SPEC, symbols=1, timeout=timeout))
    held = beam_push(sc, "full_held", desc, rows=bm.make_port_rows(sc.rng, desc))

    sc.send(sc.beats_of(ahead), gap_max=0)
    # one beat with TLAST inside a row, the last one cut by the held beat
    for index, occ in enumerate(drops):
        beats = lock_copy(sc.beats_of(occ, "natural")[:1], tlast=index < len(drops) - 1)
        sc.send(beats, gap_max=0)
    beats = sc.beats_of(held, "natural")
    sc.send(beats[:1], gap_max=0)
    sc.source_gap(lm.beam_gap_bounds(timeout)[1])
    sc.send(beats[1:], gap_max=0)
    statuses = [occ.entry.result.status for occ in drops]
    assert statuses == [lm.STATUS_ROW_LENGTH] * (len(drops) - 1) + [lm.STATUS_TRUNCATED]
    assert held.entry.result.status == lm.STATUS_TIMEOUT

    # every report up to the sixth drop's, then the set is written
    sc.wait_reports(len(sc.block.entries) - 1)
    lock_store_port(sc, 0, port, words, ready=True)
    sc.wait_reports(len(sc.block.entries))


def send_gaps_from_end(sc, beats, gaps):
    """Beats with TVALID low for gaps[k] cycles before the k-th beat from the end."""
    width = 6 if sc.multi else 5
    for index, (data, tuser, last) in enumerate(beats):
        gap = gaps.get(len(beats) - index, 0)
        if gap:
            sc.block.gap(gap)
        sc.source.append(f"B {gap} {tuser:0{width}x} {last} {data:032x}")
        sc.block.beat(data, tuser, last)


def beam_lock_wait(sc, case):
    """Weight writes around the release after a timeout counted while the first beat waits.

    The write offsets of a case count from the cycle in which the count is
    expected to reach TIMEOUT, and the testbench judges them from the cycle
    that it sees at the ports.
    """
    tags, ports, beams, probe = beam_setup(sc, case, 0x30)
    port = case.get("port", 5)
    words = lock_port_words(sc, 0, port, beams, beam_weights_for(sc, probe))
    lock_store_port(sc, 0, port, words, ready=True)
    ahead = bm.beam_desc(sc.num_streams, 0, ports, sc.num_streams, 1, **BEAM_SPEC)
    beam_write_set(sc, 1, beam_weights_for(sc, ahead), ports)

    for kind, offsets in case["waits"].items():
        patterns = ["line"] if kind == "wait_direct" else list(WAIT_PATTERNS)
        for timeout in case["timeouts"]:
            for pattern in patterns:
                for offset in offsets:
                    sc.wait_reports(len(sc.block.entries))
                    sc.write(st.REG_IRQ_STATUS, 0xFF)
                    value = lm.weight_word((-1000 - 64 * offset, 700 + LOCK_WAITS[kind]))
                    lock_wait_occasion(sc, case, kind, timeout, pattern,
                                       offset + timeout + WAIT_PACE[kind], tags, port, words,
                                       value)
        sc.host.append(f"LOCKCHECK {LOCK_WAITS[kind]} 1 1 1")

    lock_wait_full(sc, case, tags, port, words)

    beam_serve_after(sc, "lock_wait_after", tags, ports, beams, BEAM_SPEC)
    return 0


BEAM_ITEMS = {
    "basic": beam_basic,
    "errors": beam_errors,
    "abort": beam_abort,
    "reset": beam_reset,
    "alternate": beam_alternate,
    "rewrite": beam_rewrite,
    "notready": beam_notready,
    "timeout": beam_timeout,
    "gates": beam_gates,
    "after_reset": beam_after_reset,
    "power": beam_power,
    "pair": beam_pair,
    "lock_release": beam_lock_release,
    "lock_abort": beam_lock_abort,
    "lock_wait": beam_lock_wait,
    "exp_wrap": beam_exp_wrap,
}


def scenario_beam(sc, case):
    """Beam-mode occasions of the item that the case names, every report against the model."""
    sc.setup(ring_size=case.get("ring_size", 1024))
    return BEAM_ITEMS[case["item"]](sc, case)
