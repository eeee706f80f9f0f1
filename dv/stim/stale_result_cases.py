# ============================================================================
# stale_result_cases.py : context reset with its result held in the ingress
# ============================================================================
"""Context resets that end while a result of the context is still held in
the ingress behind a full result path, with the freed entry pushed again at
once. Every run is judged by the testbench against the bit-accurate model."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import lnt_model as lm  # noqa: E402
from dv.stim import beams as bm  # noqa: E402
from dv.stim import ctx_collisions as cc  # noqa: E402
from dv.stim import ctx_scenarios as cs  # noqa: E402
from dv.stim import lnt_stim as st  # noqa: E402
from dv.stim import port_rule_cases as pr  # noqa: E402
from dv.stim import scenarios as sn  # noqa: E402

Failure = cc.Failure

# a run that loses a report hangs, so it is cut off well past its end
MAX_CYCLES = 150_000
TRACES = ["+trace_host", "+trace_beats", "+dump"]

HELD_TAG = 0xD0
NEW_TAGS = (0xE0, 0xE1, 0xE2)
FILLER_TAG = 0xF0
TAIL_TAG = 0x70
LEAD_ROOTS = {16: 64, 4: 16}
# The skipped results fill what lies between the lead occasion and the held
# result: three detector job slots, the job register, four FIFO places and
# the result register of the ingress.
SKIPPED = 9
HELD_WSET = 1
HELD_PORTS = 16
BAD_STREAM = 3
# cycles from the last beat sent to the abort of the held entry, so that the
# packet ahead of it is decided first
SETTLE = 64

# Placed events (new abort, new push or new first beat) in cycles from the
# AWVALID rise of the lead report. The held result leaves the ingress a few
# cycles before that rise.
OFFSETS = (-4000, -300, -30, -6, -4, -3, -2, -1, 0, 1, 30)
# The skip runs see the held result leave two cycles before the rise, so a
# new abort or push counts as meeting it from this many cycles before.
HELD_EDGE = 3
# reset ahead of the placed event
MARGIN = 400
# Resets set up at these cycles from the same rise, the new entries after them
RESETS = (-5, -3, -2, -1, 0, 2)
RESET_LEAD = 60
LOCK_READS = 40
MIN_HELD = 4


class Runner(cc.Runner):
    """Runner of ctx_collisions with a watchdog, keeping the expected headers of a run."""

    expected_headers = None

    def run(self, label, scenario, *args, plusargs=()):
        def kept(sc, *inner):
            limit = scenario(sc, *inner)
            self.expected_headers = sc.outputs["reset_context.json"]
            return limit

        return super().run(label, kept, *args,
                           plusargs=[f"+max_cycles={MAX_CYCLES}"] + list(plusargs))


# ----------------------------------------------------------------------------
# Scenario
# ----------------------------------------------------------------------------


def lead_desc(sc, tag, roots):
    return sn.build_desc(sc, dict(streams=1, symbols=2, roots=list(range(1, roots + 1)), ncs=13,
                                  shifts=1, preambles=roots), tag)


def held_beam_desc(sc, tag):
    return bm.beam_desc(sc.num_streams, tag, HELD_PORTS, sc.num_streams, HELD_WSET, symbols=2)


def queue_count(sc, count):
    sc.read_global(st.GLOBAL_STATUS, count << 4, cc.STATUS_QUEUE_COUNT)


def bad_first_beat(sc, occ):
    """First beat of the packet of occ alone, with TLAST and a stream out of range."""
    data, tuser, _ = sc.beats_of(occ)[0]
    return [[data, (tuser & ~0xF) | BAD_STREAM, 1]]


def stall_setup(sc, roots, skipped):
    """Lead occasion of context 2 and the skipped and later entries of context 0.

    Context 1 gets a quota of one entry and context 3 the rest of the queue,
    for fillers that leave a reset of context 1 only its own entry to free.
    Returns the lead, the skipped and the later occasion and the filler count.
    """
    fillers = lm.QUEUE_DEPTH - skipped - 3
    cs.ctx_setup(sc, quotas=(skipped + 1, 1, 1, fillers))
    tags = sn.Tags(HELD_TAG + 1)
    sc.use(2)
    desc = lead_desc(sc, tags.next(), roots)
    lead = sc.push("lead", desc, sn.random_signal(sc.rng, desc, 10.0, ues=3), expect_reason=0)
    sc.use(0)
    skipped = [sc.push("skipped", cc.small(sc, tags.next()), expect_reason=0)
               for _ in range(skipped)]
    later = sc.push("later", cc.small(sc, tags.next()), expect_reason=0)
    return lead, skipped, later, fillers


def push_fillers(sc, count):
    sc.use(3)
    for index in range(count):
        sc.push("filler", cc.small(sc, FILLER_TAG + index), expect_reason=0)
    queue_count(sc, lm.QUEUE_DEPTH)


def drop_fillers(sc):
    """Context 3 is reset, which frees its waiting entries without reports."""
    sc.context_reset(3)
    sc.context_reset_done(3)
    sc.use(3)
    sc.read(st.REG_STATUS, 0, cc.STATUS_QUEUE_COUNT | st.STATUS_RESETTING)


def reset_held(sc, delay, reset_at=None):
    """Context 1 reset delay cycles after its held result was decided, or set up in reset_at."""
    sc.wait(SETTLE + delay)
    if reset_at is None:
        sc.context_reset(1)
    else:
        cc.arm_reset(sc, 1)
        cc.lock(sc)
        cc.timed_reset(sc, 1, reset_at)
        cc.free(sc)
    sc.context_reset_done(1)
    sc.use(1)
    sc.read(st.REG_STATUS, 0, cc.STATUS_QUEUE_COUNT | st.STATUS_RESETTING)
    # a reset placed late meets the commits of other contexts
    if reset_at is None:
        queue_count(sc, lm.QUEUE_DEPTH - 1)
    cs.ring_again(sc, 1)


def timed_push(sc, name, desc, rows, at):
    """Push of the current context with its setup phase in cycle at.

    A beam-mode push is followed by WSTATUS reads every two cycles for
    LOCK_READS cycles, each of which must show the set locked.
    """
    sc.write_descriptor(desc)
    cc.lock(sc)
    cc.timed_write(sc, at, cc.cmd_address(sc.ctx), st.CMD_PUSH)
    reason, entry = sc.block.push(desc, sc.root_written, None, sc.ctx)
    assert reason == 0, reason
    cc.timed_read(sc, at + 4, lm.page_address(sc.ctx, st.REG_PUSH_RESULT),
                  cc.result_word(0, desc.tag), 0xFFFF)
    if desc.ports_log2:
        locked = 4 << (desc.wset & 1)
        for cycle in range(at + 6, at + 6 + LOCK_READS, 2):
            cc.timed_read(sc, cycle, lm.page_address(sc.ctx, st.REG_WSTATUS), locked, locked)
    cc.free(sc)
    sc.block.push_result_seen(sc.ctx)
    sc.root_written = [False] * 64
    sc.sync()
    return st.Occasion(name, desc, rows, entry)


def timed_abort(sc, tag, at):
    """Abort of the current context with its setup phase in cycle at."""
    cc.lock(sc)
    cc.timed_write(sc, at, cc.cmd_address(sc.ctx), st.CMD_ABORT | (tag << 8))
    cc.free(sc)
    target = sc.block.abort(tag, sc.ctx)
    sc.sync()
    return target


def timed_source(sc, at):
    """The beats queued next are held until cycle at."""
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    cc.lock(sc)
    sc.host.append(f"TSIG {at} {key}")
    # a transfer inside the hold, so that the bus is freed on a clock edge
    cc.timed_read(sc, "+0", lm.page_address(sc.ctx, st.REG_STATUS))
    cc.free(sc)


def tail(sc):
    """One more occasion in every context, all reported."""
    cs.ring_again(sc, 3)
    for ctx in range(lm.NUM_CONTEXTS):
        sc.use(ctx)
        occ = sc.push("tail", cc.small(sc, TAIL_TAG + ctx), expect_reason=0)
        cs.send(sc, occ)
    cs.wait_all(sc, *range(lm.NUM_CONTEXTS))


def scenario_held(sc, mode, roots, delay=0, at=None, reset_at=None):
    """Context 1's aborted entry held in the ingress while context 1 is reset, then reused.

    Context 2's lead occasion holds the detector. A packet of context 0
    skips its SKIPPED older entries, whose MISSING_DATA results fill the
    job slots, the job register and the result FIFO behind it. Context 1
    aborts its waiting entry H, whose result then waits in the ingress, and
    is reset delay cycles later. The freed entry of H, the only free entry,
    is pushed again by context 1 at once. In mode abort the new entry is
    aborted, and in mode lock it is a beam-mode push whose weight set must
    stay locked after H's result has left. With at, the new abort or push
    has its setup phase in that cycle, and with reset_at the reset write.
    """
    lead, _, later, fillers = stall_setup(sc, roots, SKIPPED)
    if mode == "lock":
        sc.use(1)
        probe = held_beam_desc(sc, 0)
        sn.beam_write_set(sc, HELD_WSET, sn.beam_weights_for(sc, probe), HELD_PORTS)
    sc.use(1)
    held = sc.push("held", cc.small(sc, HELD_TAG), expect_reason=0)
    push_fillers(sc, fillers)

    # processing order: lead, the skipped entries, later, held
    cs.send(sc, lead)
    cs.send(sc, later)
    cs.source_reached(sc)
    sc.wait(SETTLE)
    sc.use(1)
    assert sc.abort(HELD_TAG, ordered=True) is held.entry
    reset_held(sc, delay, reset_at)

    if mode == "abort":
        again = sc.push("again", cc.small(sc, HELD_TAG), expect_reason=0)
        if reset_at is None:
            queue_count(sc, lm.QUEUE_DEPTH)
        if at is None:
            assert sc.abort(HELD_TAG) is again.entry
        else:
            assert timed_abort(sc, HELD_TAG, at) is again.entry
        drop_fillers(sc)
        cs.wait_all(sc, 0, 1, 2)
        expected = [(HELD_TAG, lm.STATUS_ABORTED, 0)]
    else:
        desc = held_beam_desc(sc, HELD_TAG)
        signal = sn.beam_signal(sc, desc)
        if at is None:
            again = sn.beam_push(sc, "again", desc, signal)
            if reset_at is None:
                queue_count(sc, lm.QUEUE_DEPTH)
        else:
            # reports of other contexts may commit before the count could be read
            again = timed_push(sc, "again", desc, bm.make_port_rows(sc.rng, desc, signal), at)
        drop_fillers(sc)
        sc.use(1)
        sc.weight_read(st.REG_WSTATUS)
        # H's result leaves the ingress before the report of later commits
        cs.wait_all(sc, 0, 2)
        sc.weight_read(st.REG_WSTATUS)
        sc.weight_write(st.REG_WADDR, HELD_WSET << 10)
        assert sc.weight_write(st.REG_WDATA, lm.weight_word((0x123, -0x45))), "set not locked"
        sc.weight_read(st.REG_WSTATUS)
        cs.send(sc, again)
        cs.wait_all(sc, 1)
        expected = [(HELD_TAG, lm.STATUS_OK, 0)]
    tail(sc)
    sc.outputs["reset_context.json"] = expected
    return 0


def scenario_skip(sc, roots, delay=0, at=None, reset_at=None):
    """New entries of context 1 skipped as MISSING_DATA while its aborted result is held.

    As in scenario_held, but context 0 skips one entry fewer and its later
    packet is a single beat dropped with ROW_RANGE, whose result takes the
    last place in the result path. The ingress can then close that packet
    and keeps a buffer half free, so a first beat is taken while the aborted
    result of context 1 waits behind it. After its reset, context 1 pushes
    an entry with the old tag into the entry of that result, the only free
    one. Context 3 is then reset to free its entries, context 1 pushes two
    more and sends the packet of the last, released in cycle at when given.
    Its first beat must wait for the held result, and the two older entries
    are then completed as MISSING_DATA. With reset_at the reset write has
    its setup phase in that cycle.
    """
    count = len(NEW_TAGS)
    lead, skipped, later, fillers = stall_setup(sc, roots, SKIPPED - 1)
    sc.use(1)
    held = sc.push("held", cc.small(sc, NEW_TAGS[0]), expect_reason=0)
    push_fillers(sc, fillers)

    # processing order: lead, the skipped entries, later, held
    cs.send(sc, lead)
    sc.use(0)
    sc.send(bad_first_beat(sc, later), gap_max=0)
    cs.source_reached(sc)
    assert all(occ.entry.result.status == lm.STATUS_MISSING_DATA for occ in skipped)
    assert later.entry.result.status == lm.STATUS_ROW_RANGE
    sc.wait(SETTLE)
    sc.use(1)
    assert sc.abort(NEW_TAGS[0], ordered=True) is held.entry
    reset_held(sc, delay, reset_at)

    # the first new entry takes the entry of the held result
    new = [sc.push("new", cc.small(sc, NEW_TAGS[0]), expect_reason=0)]
    if reset_at is None:
        queue_count(sc, lm.QUEUE_DEPTH)
    drop_fillers(sc)
    assert not sc.write_quota(3, 1)
    assert not sc.write_quota(1, count)
    sc.use(1)
    new += [sc.push("new", cc.small(sc, tag), expect_reason=0) for tag in NEW_TAGS[1:]]
    if at is not None:
        timed_source(sc, at)
    cs.send(sc, new[-1])

    # model outcome against sections 2.3 and 5.9
    assert all(occ.entry.result.status == lm.STATUS_MISSING_DATA for occ in new[:-1])
    assert [occ.entry.seq for occ in new] == list(range(count))
    orders = [occ.entry.order for occ in new]
    assert orders == sorted(orders) and len(set(orders)) == count, orders
    cs.wait_all(sc, 0, 1, 2)
    tail(sc)
    sc.outputs["reset_context.json"] = ([(tag, lm.STATUS_MISSING_DATA, seq)
                                         for seq, tag in enumerate(NEW_TAGS[:-1])]
                                        + [(NEW_TAGS[-1], lm.STATUS_OK, count - 1)])
    return 0


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------


def host_cycles(output, line):
    """Cycles in which the host started each of its lines equal to line."""
    return [int(c) for c in re.findall(rf"^host (\d+) {re.escape(line)}$", output, re.MULTILINE)]


def first_report(output, ctx):
    """Cycle in which AWVALID rises for the first burst into the ring of a context.

    The rise is taken rather than the handshake, because AWREADY of the
    memory model stalls at random.
    """
    found = [b["rise"] for b in pr.bursts(output) if pr.ring_of(b["addr"]) == ctx]
    if not found:
        raise Failure(f"no report of context {ctx}")
    return found[0]


def reset_access(output, ctx):
    found = re.findall(rf"^context {ctx} reset: access phase in cycle (\d+)$", output,
                       re.MULTILINE)
    if not found:
        raise Failure(f"no reset of context {ctx}")
    return int(found[0])


def beats_after(output, ctx, cycle, count):
    """Cycles of the first count beats of a context accepted after cycle."""
    found = [int(m[1]) for m in re.finditer(rf"^beat (\d+) context {ctx} ", output, re.MULTILINE)
             if int(m[1]) > cycle]
    if len(found) < count:
        raise Failure(f"{len(found)} beats of context {ctx} after cycle {cycle}, "
                      f"{count} expected")
    return found[:count]


def ring_headers(folder, tags):
    """(tag, status, sequence number) of every dumped report header with one of tags."""
    path = folder / "records.txt"
    if not path.exists():
        raise Failure(f"no record dump in {folder}")
    words = path.read_text().split()
    headers = []
    index = 0
    while index < len(words):
        if words[index] != "R":
            raise Failure(f"record dump out of step at word {index}")
        length = int(words[index + 2])
        header = int(words[index + 3], 16)
        if header & 0xF == 1 and (header >> 8) & 0xFF in tags:
            headers.append(((header >> 8) & 0xFF, (header >> 4) & 0xF, (header >> 16) & 0xFFFF))
        index += 3 + length
    return headers


def check_headers(runner, label):
    """Reports of context 1 after its reset against section 6: tag, status, sequence number.

    The dump follows each ring in its own order, so the order of the
    context's reports is checked with them.
    """
    expected = [tuple(e) for e in runner.expected_headers]
    seen = ring_headers(runner.directory / label, {tag for tag, _, _ in expected})
    if seen != expected:
        names = lm.STATUS_NAMES
        text = ", ".join(f"{t:02x} {names[s]} seq {q}" for t, s, q in seen) or "nothing"
        want = ", ".join(f"{t:02x} {names[s]} seq {q}" for t, s, q in expected)
        raise Failure(f"run {label}: reports of context 1 after its reset read {text}, "
                      f"expected {want}")


def host_event(output, mode):
    """Host line of the new abort or of the push that the new packet follows."""
    command = st.CMD_ABORT | (HELD_TAG << 8) if mode == "abort" else st.CMD_PUSH
    line = f"W {lm.page_address(1, st.REG_CMD):04x} {command:08x}"
    placed = host_cycles(output, line)
    # the first command is on the held entry, the ones after the reset on the new entries
    index = len(NEW_TAGS) if mode == "skip" else 1
    if len(placed) <= index:
        raise Failure(f"mode {mode}: {len(placed)} host lines {line}, {index + 1} expected")
    return placed[index]


def timed_event(output, mode):
    """Setup cycle of the timed abort or push of context 1, or None."""
    command = st.CMD_ABORT | (HELD_TAG << 8) if mode == "abort" else st.CMD_PUSH
    address = lm.page_address(1, st.REG_CMD)
    found = [cycle for cycle, addr, data, _ in cc.timed(output, "W")
             if addr == address and data == command]
    return found[0] if found else None


def held_case(output, mode, lead):
    """Whether the run met the held result, and a line that says how it is known.

    A new abort or push counts when its setup phase comes HELD_EDGE cycles
    or more before the AWVALID rise of the lead report, because the held
    result leaves the ingress only once the lead occasion has left the
    detector. A new packet counts when TREADY falls behind its second beat,
    which in direct mode only a first beat that waits in the input register
    does (section 2.3).
    """
    reset = reset_access(output, 1)
    text = f"reset {reset - lead:+d} from the lead report"
    if mode != "skip":
        event = timed_event(output, mode) or host_event(output, mode)
        what = "aborted" if mode == "abort" else "pushed"
        return event <= lead - HELD_EDGE, f"{text}, new entry {what} {event - lead:+d}"
    first, second, third = beats_after(output, 1, reset, 3)
    stall = third - second - 1
    text += (f", new first beat {first - lead:+d}, TREADY low {stall} cycles behind the "
             f"second beat, third beat {third - lead:+d}")
    return stall > 0, text


def place(runner, mode, label, delay, at=None, reset_at=None):
    """One run of a mode, its reports of context 1 checked.

    Returns the lead report cycle, the cycle of the event to place, the
    reset access phase, whether the held result was met and a line on the
    placement.
    """
    roots = LEAD_ROOTS[runner.streams]
    if mode == "skip":
        out = runner.run(label, scenario_skip, roots, delay, at, reset_at, plusargs=TRACES)
    else:
        out = runner.run(label, scenario_held, mode, roots, delay, at, reset_at, plusargs=TRACES)
    check_headers(runner, label)
    lead = first_report(out, 2)
    held, text = held_case(out, mode, lead)
    event = host_event(out, mode) if at is None else at
    return lead, event, reset_access(out, 1), held, text


def sweep(runner, modes):
    """Every mode run without delay, with its event at OFFSETS and with its reset at RESETS."""
    bad = []
    for mode in modes:
        try:
            lead, event, reset, held, text = place(runner, mode, f"{mode}_first", 0)
        except Failure as failure:
            bad.append(f"mode {mode} without delay: {failure}")
            continue
        print(f"mode {mode} without delay: AWVALID of the lead report rises in cycle {lead}, "
              f"{text}, {'held' if held else 'not held'}")
        if not held:
            bad.append(f"mode {mode}: the run without delay did not meet the held result")
        count = int(held)
        runs = 1
        placements = [(offset, "event", lead + offset - MARGIN - event, lead + offset, None)
                      for offset in OFFSETS]
        # the reset write is set up in its cycle, with the bus held from RESET_LEAD before
        placements += [(offset, "reset", lead + offset - RESET_LEAD - reset, None, lead + offset)
                       for offset in RESETS]
        for offset, what, delay, at, reset_at in placements:
            if delay <= 0:
                raise Failure(f"mode {mode}: {what} at {offset} lies before the run without delay")
            label = f"{mode}_{what}{offset:+d}"
            try:
                moved, _, _, held, text = place(runner, mode, label, delay, at, reset_at)
            except Failure as failure:
                bad.append(f"mode {mode}, {what} at {offset}: {failure}")
                continue
            if moved != lead:
                bad.append(f"mode {mode}, {what} at {offset}: AWVALID of the lead report rises "
                           f"in cycle {moved}, not {lead}, so the placement is lost")
            runs += 1
            count += held
            print(f"mode {mode}, {what} at {offset}: {text}, {'held' if held else 'not held'}")
        print(f"mode {mode}: held result met in {count} of {runs} runs")
        if count < MIN_HELD:
            bad.append(f"mode {mode}: held result met in {count} runs, {MIN_HELD} needed")
    if bad:
        raise Failure("; ".join(bad))


def test_held(runner):
    sweep(runner, ("abort", "lock"))


def test_skip(runner):
    sweep(runner, ("skip",))


def main():
    tests = dict(held=test_held, skip=test_skip)
    args = cc.case_parser(tests).parse_args()
    runner = cc.case_runner(args, "top_ctx_stale_", (), Runner)
    return cc.run_test(runner, lambda: tests[args.test](runner))


if __name__ == "__main__":
    sys.exit(main())
