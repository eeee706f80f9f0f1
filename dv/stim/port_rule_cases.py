# ============================================================================
# port_rule_cases.py : AXI4, stream and context reset rules at the ports
# ============================================================================

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import lnt_model as lm  # noqa: E402
from dv.stim import ctx_collisions as cc  # noqa: E402
from dv.stim import ctx_scenarios as cs  # noqa: E402
from dv.stim import lnt_stim as st  # noqa: E402
from dv.stim import scenarios as sn  # noqa: E402

Failure = cc.Failure

# write-first orders of the memory model
AXI_MODES = {
    "aw_wait_w": ("+aw_wait_w",),
    "aw_wait_w_w_wait_aw": ("+aw_wait_w", "+w_wait_aw"),
}

LONG_REPORT = dict(streams=2, symbols=2, roots=[11, 12, 13, 14], ncs=8, shifts=16,
                   preambles=64, threshold=0)

# ----------------------------------------------------------------------------
# Port traces
# ----------------------------------------------------------------------------

BEAT_LINE = re.compile(r"^beat (\d+) context (\d+) stream (\d+) symbol (\d+) tag (\d+) "
                       r"exp \d+ last (\d)$", re.MULTILINE)
PORT_LINE = re.compile(r"^port (\d+) aw (\d)(\d) w (\d)(\d)(\d) b (\d)(\d)$", re.MULTILINE)
AW_LINE = re.compile(r"^axi \d+ AW addr ([0-9a-f]+) len (\d+)$", re.MULTILINE)


def packets(output):
    """Accepted beats grouped by packet: list of (context, tag, [cycles])."""
    out = []
    current = None
    for m in BEAT_LINE.finditer(output):
        cycle, ctx, tag, last = int(m[1]), int(m[2]), int(m[5]), int(m[6])
        if current is None or (current[0], current[1]) != (ctx, tag):
            current = (ctx, tag, [])
            out.append(current)
        current[2].append(cycle)
        if last:
            current = None
    return out


def bursts(output):
    """Every address handshake as (address, length, AW cycle, B cycle), in issue order."""
    addresses = [(int(m[1], 16), int(m[2])) for m in AW_LINE.finditer(output)]
    aw_cycles = []
    b_cycles = []
    rises = []
    previous = False
    for m in PORT_LINE.finditer(output):
        cycle = int(m[1])
        awvalid = m[2] == "1"
        if awvalid and m[3] == "1":
            aw_cycles.append(cycle)
        if m[7] == "1" and m[8] == "1":
            b_cycles.append(cycle)
        if awvalid and not previous:
            rises.append(cycle)
        previous = awvalid and m[3] != "1"
    if len(addresses) != len(aw_cycles):
        raise Failure(f"{len(addresses)} AW lines of the memory against {len(aw_cycles)} "
                      "address handshakes at the ports")
    out = []
    for index, (addr, length) in enumerate(addresses):
        b = b_cycles[index] if index < len(b_cycles) else None
        out.append(dict(addr=addr, len=length, aw=aw_cycles[index], b=b, rise=rises[index]))
    return out


def ring_of(addr):
    return (addr - cs.RING_BASE) // cs.RING_STRIDE


# ----------------------------------------------------------------------------
# Stimulus helpers
# ----------------------------------------------------------------------------


def send_gaps(sc, beats, gaps):
    """Beats with TVALID low for gaps[i] cycles before beat i, the model told of every gap."""
    width = 6 if sc.multi else 5
    for index, (data, tuser, last) in enumerate(beats):
        gap = gaps.get(index, 0)
        if gap:
            sc.block.gap(gap)
        sc.source.append(f"B {gap} {tuser:0{width}x} {last} {data:032x}")
        sc.block.beat(data, tuser, last)


def push(sc, name, spec, tag, signal_db=10.0, ues=1):
    desc = sn.build_desc(sc, spec, tag)
    return sc.push(name, desc, sn.random_signal(sc.rng, desc, signal_db, ues=ues),
                   expect_reason=0)


def bus_error_resume(sc, ctx, tags):
    """A report of the context ends on DECERR, the ring is moved while halted and resumed."""
    sc.use(ctx)
    bad_base = 0x40_0000_0000 - 0x10_0000
    good_base = cs.ring_base(ctx) + 0x10_0000
    cs.wait_all(sc, ctx)
    sc.write_ring(st.REG_CTRL, 1)
    sc.host.append(f"MEMERR 0 {bad_base:x} 100000 3")
    sc.host.append(f"RING {bad_base:010x} 128{sc.ring_arg()}")
    sc.write_ring(st.REG_RING_BASE_LO, bad_base & 0xFFFFFFFF)
    sc.write_ring(st.REG_RING_BASE_HI, bad_base >> 32)
    sc.write_ring(st.REG_RING_SIZE, 128)
    sc.write(st.REG_RING_CONS, 0)
    sc.write_ring(st.REG_CTRL, 3)
    sc.host.append(f"RINGGO{sc.ring_arg()}")
    occ = push(sc, "bus_error", LONG_REPORT, tags.next())
    cs.send(sc, occ)
    sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_BUS_ERROR, st.IRQ_BUS_ERROR)
    sc.read(st.REG_RING_PROD, 0)
    sc.block.contexts[ctx].ring.halt()

    # moved while halted, then resumed
    sc.host.append(f"RING {good_base:010x} 200{sc.ring_arg()}")
    sc.write_ring(st.REG_RING_BASE_LO, good_base & 0xFFFFFFFF)
    sc.write_ring(st.REG_RING_BASE_HI, good_base >> 32)
    sc.write_ring(st.REG_RING_SIZE, 200)
    sc.write(st.REG_CMD, st.CMD_RESUME)
    sc.block.contexts[ctx].ring.resume()
    sc.host.append(f"RINGGO{sc.ring_arg()}")
    cs.wait_all(sc, ctx)
    sc.read(st.REG_STATUS, 0, st.STATUS_HALTED)
    sc.write(st.REG_IRQ_STATUS, 0xFF)


# ----------------------------------------------------------------------------
# Write-first memory orders
# ----------------------------------------------------------------------------


def scenario_axi_wfirst(sc):
    """Occasions of three contexts, long and short reports, and a resumed bus error."""
    cs.ctx_setup(sc, contexts=(0, 1, 2))
    tags = sn.Tags(0x20)
    sc.use(0)
    first = push(sc, "long", LONG_REPORT, tags.next())
    cs.send(sc, first)
    cs.wait_all(sc, 0)
    for round_index in range(2):
        occs = []
        for ctx in (0, 1, 2):
            sc.use(ctx)
            spec = LONG_REPORT if ctx == round_index else dict(streams=2, symbols=2, roots=[11])
            occs.append(push(sc, f"round{round_index}", spec, tags.next()))
        for occ in occs:
            cs.send(sc, occ, gap_max=2)
    bus_error_resume(sc, 1, tags)
    occs = []
    for ctx in (1, 0, 2):
        sc.use(ctx)
        occs.append(push(sc, "after_resume", LONG_REPORT, tags.next()))
    for occ in occs:
        cs.send(sc, occ)
    sc.use(0)
    cs.service_orders(sc)
    return 0


def test_axi_wfirst(runner):
    bad = []
    for mode, plusargs in AXI_MODES.items():
        try:
            runner.run(mode, scenario_axi_wfirst, plusargs=plusargs)
        except Failure as failure:
            bad.append(str(failure))
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Abort of a waiting descriptor while another context's packet is open
# ----------------------------------------------------------------------------

OPEN_SPEC = dict(streams=4, symbols=12, roots=[1, 2], ncs=13, shifts=8)
ABORT_CUTS = (100, 400, 700, 1000)


def open_gaps(count):
    """Two idle cycles before three beats of every four, about 4,500 cycles for 1,728 beats."""
    return {index: 2 for index in range(1, count) if index % 4}


def scenario_abort_open(sc):
    cs.ctx_setup(sc, contexts=(0, 3))
    tags = sn.Tags(0x70)
    for cut in ABORT_CUTS:
        sc.use(0)
        open_occ = push(sc, "open", OPEN_SPEC, tags.next(), ues=2)
        sc.use(3)
        waiting = push(sc, "waiting", dict(streams=2, symbols=2, roots=[11]), tags.next())
        beats = sc.beats_of(open_occ)
        gaps = open_gaps(len(beats))
        mark = sc.keys
        sc.keys += 1
        send_gaps(sc, beats[:cut], gaps)
        sc.source_mark(mark)
        sc.wait_source(mark)
        sc.abort(waiting.desc.tag, ordered=True)
        send_gaps(sc, beats[cut:], {i - cut: g for i, g in gaps.items() if i >= cut})
        cs.wait_all(sc, 0, 3)
    sc.use(0)
    cs.service_orders(sc)
    return 0


def test_abort_open(runner):
    output = runner.run("rounds", scenario_abort_open, plusargs=("+trace_beats",))
    opened = [p for p in packets(output) if p[0] == 0]
    aborted = [b for b in bursts(output) if ring_of(b["addr"]) == 3]
    if len(opened) != len(ABORT_CUTS) or len(aborted) != len(ABORT_CUTS):
        raise Failure(f"{len(opened)} packets of context 0 and {len(aborted)} bursts of "
                      f"context 3 for {len(ABORT_CUTS)} rounds")
    bad = []
    for cut, packet, burst in zip(ABORT_CUTS, opened, aborted):
        cycles = packet[2]
        last = cycles[-1]
        what = (f"abort after beat {cut}: packet open from cycle {cycles[0]} to {last}, "
                f"ABORTED report addressed in cycle {burst['aw']}, response in cycle {burst['b']}")
        print(what)
        if burst["b"] is None or burst["b"] >= last:
            bad.append(f"{what}, expected its response before the last beat of the packet")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Direct-mode timeout against a gap of exact length
# ----------------------------------------------------------------------------

TIMEOUTS = (1, 2, 3, 4, 7, 16)

# in the middle of the second row
GAP_BEAT = lm.ROW_BEATS[0] * 3 // 2


def gap_plan():
    """(TIMEOUT, gap) of every occasion."""
    plan = []
    for timeout in TIMEOUTS:
        for gap in sorted({max(timeout - 1, 1), timeout}):
            plan.append((timeout, gap))
    return plan


def scenario_timeout_gap(sc):
    cs.ctx_setup(sc, contexts=(0,))
    tags = sn.Tags(0x40)
    sc.use(0)
    for timeout, gap in gap_plan():
        occ = push(sc, f"timeout{timeout}_gap{gap}",
                   dict(streams=2, symbols=2, roots=[11], timeout=timeout), tags.next())
        beats = sc.beats_of(occ)
        send_gaps(sc, beats, {GAP_BEAT: gap})
        expected = lm.STATUS_TIMEOUT if gap >= timeout else lm.STATUS_OK
        assert occ.entry.result.status == expected, (timeout, gap, occ.entry.result.status)
        cs.wait_all(sc, 0)

    # the beats after a timeout belong to the dropped occasion, no packet is counted
    sc.read(st.REG_DISCARDS, sc.block.contexts[0].discards)
    return 0


def test_timeout_gap(runner):
    output = runner.run("gaps", scenario_timeout_gap, plusargs=("+trace_beats",))
    plan = gap_plan()
    seen = packets(output)
    if len(seen) != len(plan):
        raise Failure(f"{len(seen)} packets for {len(plan)} occasions")
    bad = []
    for (timeout, gap), packet in zip(plan, seen):
        cycles = packet[2]
        idle = cycles[GAP_BEAT] - cycles[GAP_BEAT - 1] - 1 if len(cycles) > GAP_BEAT else None
        note = "TIMEOUT expected" if gap >= timeout else "OK expected"
        print(f"TIMEOUT {timeout} gap {gap}: {idle} idle cycles at the ports, {note}")
        if idle != gap:
            bad.append(f"TIMEOUT {timeout}: {idle} cycles without a beat where the source "
                       f"left {gap}")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Direct-mode timeout with the gap right after the first beat and later
# ----------------------------------------------------------------------------

FIRST_GAP_TIMEOUTS = (1, 2, 3, 5, 16, 1000, 4096)
# beat that follows the gap in the row of 36 beats
FIRST_GAP_PLACES = (("after the first beat", 1), ("after beat 2", 2), ("in mid-row", 18),
                    ("before the last beat", 35))
FIRST_GAP_SPEC = dict(streams=1, symbols=1, roots=[11])
READ_LINE = re.compile(r"^read ([0-9a-f]+) = ([0-9a-f]+)$", re.MULTILINE)
MISMATCH_LINE = re.compile(r"^MISMATCH report (\d+) .*\n\s+record\s+0\s+got (\S+)\s+"
                           r"expected (\S+)$", re.MULTILINE)


def first_gap_plan():
    """(TIMEOUT, place, beat after the gap, gap) of every occasion, in push order."""
    return [(timeout, place, beat, gap) for timeout in FIRST_GAP_TIMEOUTS
            for place, beat in FIRST_GAP_PLACES for gap in (timeout - 1, timeout)]


def header_status(record):
    return int(record[-2], 16) if record != "-" else None


def scenario_timeout_first_gap(sc):
    """One occasion per plan line, its report, IRQ_STATUS and STATUS read before the next."""
    cs.ctx_setup(sc, contexts=(0,))
    tags = sn.Tags(0x60)
    sc.use(0)
    for timeout, place, beat, gap in first_gap_plan():
        occ = push(sc, f"timeout{timeout}_beat{beat}_gap{gap}",
                   dict(FIRST_GAP_SPEC, timeout=timeout), tags.next())
        send_gaps(sc, sc.beats_of(occ), {beat: gap})
        expected = lm.STATUS_TIMEOUT if gap >= timeout else lm.STATUS_OK
        assert occ.entry.result.status == expected, (timeout, place, gap)
        cs.source_reached(sc)
        cs.wait_all(sc, 0)

        # judged after the run, so that every case is seen
        sc.read(st.REG_IRQ_STATUS, 0, 0)
        sc.read(st.REG_STATUS, 0, 0)
        sc.write(st.REG_IRQ_STATUS, 0xFF)

    # the beats after a timeout belong to the dropped occasion, no packet is counted
    sc.read(st.REG_DISCARDS, sc.block.contexts[0].discards)
    return 0


def first_gap_port_check(output, plan):
    """Failures of the gap seen at the ports and of the IRQ_STATUS and STATUS reads."""
    seen = packets(output)
    if len(seen) != len(plan):
        raise Failure(f"{len(seen)} packets for {len(plan)} occasions")
    irq_addr = lm.page_address(0, st.REG_IRQ_STATUS)
    status_addr = lm.page_address(0, st.REG_STATUS)
    reads = [(int(m[1], 16), int(m[2], 16)) for m in READ_LINE.finditer(output)]
    irqs = [value for addr, value in reads if addr == irq_addr]
    statuses = [value for addr, value in reads if addr == status_addr]
    if len(irqs) < len(plan) or len(statuses) < len(plan):
        raise Failure(f"{len(irqs)} IRQ_STATUS and {len(statuses)} STATUS reads for "
                      f"{len(plan)} occasions")
    bad = []
    for (timeout, place, beat, gap), packet, irq, status in zip(plan, seen, irqs, statuses):
        cycles = packet[2]
        case = f"TIMEOUT {timeout} gap {gap} {place}"
        idles = [b - a - 1 for a, b in zip(cycles, cycles[1:])]
        if len(cycles) != lm.ROW_BEATS[0]:
            bad.append(f"{case}: {len(cycles)} beats accepted")
            continue
        idle = idles[beat - 1]
        timed_out = gap >= timeout
        # a held TREADY after an expired count only lengthens a gap that already timed out
        if idle != gap and not (timed_out and idle > gap):
            bad.append(f"{case}: {idle} cycles without a beat where the source left {gap}")
        others = [i for index, i in enumerate(idles) if index != beat - 1
                  and (index < beat - 1 or not timed_out)]
        if any(others):
            bad.append(f"{case}: TREADY low for {sum(others)} more cycles inside the packet")
        want_irq = st.IRQ_REPORT | (st.IRQ_OCC_ERROR if timed_out else 0)
        if irq != want_irq:
            bad.append(f"{case}: IRQ_STATUS {irq:02x}, expected {want_irq:02x}")
        if status & (st.STATUS_IDLE | cc.STATUS_QUEUE_COUNT | st.STATUS_RESETTING) \
                != st.STATUS_IDLE:
            bad.append(f"{case}: STATUS {status:03x} after the report, expected IDLE and "
                       "no queued descriptor")
    return bad


def first_gap_report_check(output, plan):
    """Cases whose report differs from the model, from the MISMATCH lines of a kept-going run."""
    bad = []
    for m in MISMATCH_LINE.finditer(output):
        index = int(m[1])
        got, expected = header_status(m[2]), header_status(m[3])
        if index >= len(plan):
            bad.append(f"report {index} beyond the plan differs from the model")
            continue
        timeout, place, _, gap = plan[index]
        bad.append(f"TIMEOUT {timeout} gap {gap} {place}: report status "
                   f"{status_name(got)}, expected {status_name(expected)}")
    return bad


def status_name(code):
    if code is None:
        return "none"
    return lm.STATUS_NAMES[code] if code < len(lm.STATUS_NAMES) else str(code)


def test_timeout_first_gap(runner):
    plan = first_gap_plan()
    label = "gaps"
    try:
        output = runner.run(label, scenario_timeout_first_gap,
                            plusargs=("+trace_beats", "+keep_going"))
        failure = None
    except Failure as error:
        failure = error
        output = (runner.directory / label / "sim.log").read_text()
    bad = first_gap_report_check(output, plan)
    try:
        bad += first_gap_port_check(output, plan)
    except Failure as error:
        bad.append(str(error))
    for timeout, place, _, gap in plan:
        expected = "TIMEOUT" if gap >= timeout else "OK"
        print(f"TIMEOUT {timeout} gap {gap} {place}: {expected} expected")
    if bad:
        print(f"{len(bad)} of {len(plan)} cases fail:")
        for line in bad:
            print(f"  {line}")
        raise Failure(bad[0] + (f" (and {len(bad) - 1} more)" if len(bad) > 1 else ""))
    if failure is not None:
        raise failure


# ----------------------------------------------------------------------------
# Descriptors completed as MISSING_DATA ahead of a streaming packet
# ----------------------------------------------------------------------------

MISSING_COUNTS = tuple(range(1, 9))


def scenario_missing_stream(sc, busy, counts):
    """k descriptors of context 1 never sent, then the packet of the next one at line rate."""
    cs.ctx_setup(sc, contexts=(0, 1), quotas=[4, 12, 0, 0])
    tags = sn.Tags(0x80)
    for count in counts:
        earlier = None
        if busy:
            sc.use(0)
            earlier = push(sc, "earlier", dict(cs.B4, streams="full"), tags.next(), ues=2)
        sc.use(1)
        for index in range(count):
            push(sc, f"missing{count}_{index}", dict(streams=1, symbols=1, roots=[11]),
                 tags.next(), signal_db=None)
        target = push(sc, f"streamed{count}", dict(streams=2, symbols=2, roots=[11]),
                      tags.next())
        if earlier is not None:
            cs.send(sc, earlier)
        cs.send(sc, target)
        cs.wait_all(sc, 0, 1)
    sc.use(0)
    cs.service_orders(sc)
    return 0


def test_missing_stream(runner, counts):
    bad = []
    for busy in (False, True):
        label = "busy" if busy else "idle"
        try:
            output = runner.run(label, scenario_missing_stream, busy, counts,
                                plusargs=("+trace_beats",))
        except Failure as failure:
            bad.append(str(failure))
            continue
        streamed = [p for p in packets(output) if p[0] == 1]
        if len(streamed) != len(counts):
            raise Failure(f"run {label}: {len(streamed)} packets of context 1 for "
                          f"{len(counts)} counts")
        for count, packet in zip(counts, streamed):
            cycles = packet[2]
            holds = [(index + 1, b - a - 1) for index, (a, b) in enumerate(zip(cycles, cycles[1:]))
                     if b != a + 1]
            where = f"{label}, {count} descriptors missing"
            if holds:
                first = holds[0]
                bad.append(f"{where}: TREADY low for {sum(h for _, h in holds)} cycles inside "
                           f"the packet, first {first[1]} cycles after {first[0]} beats")
            else:
                print(f"{where}: {len(cycles)} beats in consecutive cycles from {cycles[0]}")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Context reset placed at every burst decision of a long report
# ----------------------------------------------------------------------------

RESET_WINDOW = range(-3, 1)


def scenario_reset_burst(sc, reset_at=None):
    """Long report A of context 0 and D of context 1 behind it, then CMD.RESET of context 0.

    Without reset_at the reset comes long after both reports.
    """
    cs.ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(0xA0)
    sc.use(0)
    long_occ = push(sc, "long", LONG_REPORT, tags.next())
    sc.use(1)
    behind = push(sc, "behind", dict(streams=2, symbols=2, roots=[11]), tags.next())
    cc.arm_reset(sc, 0)
    cs.send(sc, long_occ)
    cs.send(sc, behind)
    cc.lock(sc)
    if reset_at is None:
        sc.block.mark_reported(1, 0)
        cc.timed_reset(sc, 0, f"+{cc.FAR}")
    else:
        cc.timed_reset(sc, 0, reset_at)
    cc.free(sc)
    sc.context_reset_done(0)
    sc.read(st.REG_RING_PROD, 0, ctx=0)
    cs.wait_all(sc, 1)
    cs.ring_again(sc, 0)
    after = push(sc, "after", dict(streams=2, symbols=2, roots=[11]), tags.next())
    cs.send(sc, after)
    cs.wait_all(sc, 0)
    return 0


def test_reset_burst(runner):
    output = runner.run("find", scenario_reset_burst)
    far = cc.timed(output, "W")[0][0]
    lock = cc.lock_cycle(output)
    reference = [b for b in bursts(output)
                 if ring_of(b["addr"]) == 0 and lock < b["rise"] < far]
    if len(reference) < 4:
        raise Failure(f"{len(reference)} bursts of the long report, expected at least 4")
    rises = [b["rise"] for b in reference]
    print("AWVALID of the long report rises in cycles " + " ".join(map(str, rises)))
    bad = []
    for index, rise in enumerate(rises):
        for offset in RESET_WINDOW:
            access = rise + offset
            label = f"burst{index}_access{offset:+d}"
            try:
                runner.run(label, scenario_reset_burst, access - 1)
            except Failure as failure:
                bad.append(f"burst {index}, access phase {offset:+d} from its AWVALID rise "
                           f"in cycle {rise}: {failure}")
    if bad:
        raise Failure("; ".join(bad))


TESTS = {
    "axi_wfirst": lambda runner, args: test_axi_wfirst(runner),
    "abort_open": lambda runner, args: test_abort_open(runner),
    "timeout_gap": lambda runner, args: test_timeout_gap(runner),
    "timeout_first_gap": lambda runner, args: test_timeout_first_gap(runner),
    "missing_stream": lambda runner, args: test_missing_stream(
        runner, tuple(args.counts or MISSING_COUNTS)),
    "reset_burst": lambda runner, args: test_reset_burst(runner),
}


def main():
    parser = cc.case_parser(TESTS)
    parser.add_argument("--counts", type=int, nargs="*")
    args = parser.parse_args()
    runner = cc.case_runner(args, "top_port_")
    return cc.run_test(runner, lambda: TESTS[args.test](runner, args))


if __name__ == "__main__":
    sys.exit(main())
