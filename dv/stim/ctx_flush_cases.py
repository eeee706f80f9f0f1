# ============================================================================
# ctx_flush_cases.py : aborts, context resets and pushes around detector jobs
# ============================================================================
"""Top-level runs of aborts and context resets that meet the detector's job
queue. Every run is judged by the testbench against the bit-accurate model,
and the sweeps place the reset on cycles found by a first run."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import lnt_model as lm  # noqa: E402
from dv.stim import ctx_collisions as cc  # noqa: E402
from dv.stim import ctx_scenarios as cs  # noqa: E402
from dv.stim import lnt_stim as st  # noqa: E402
from dv.stim import port_rule_cases as pr  # noqa: E402
from dv.stim import scenarios as sn  # noqa: E402

Failure = cc.Failure

# a run that loses a report hangs, so it is cut off well past its end
MAX_CYCLES = 150_000


class Runner(cc.Runner):
    """Runner of ctx_collisions with a watchdog of its own."""

    def run(self, label, scenario, *args, plusargs=()):
        return super().run(label, scenario, *args,
                           plusargs=[f"+max_cycles={MAX_CYCLES}"] + list(plusargs))


def last_beat(output, ctx, tag):
    """Cycle of the TLAST beat of a packet."""
    found = [int(m[1]) for m in re.finditer(
        rf"^beat (\d+) context {ctx} stream \d+ symbol \d+ tag {tag} exp \d+ last 1$", output,
        re.MULTILINE)]
    if len(found) != 1:
        raise Failure(f"{len(found)} last beats of tag {tag} in context {ctx}, one expected")
    return found[0]


# ----------------------------------------------------------------------------
# Detector jobs queued with the job queue wrapped
# ----------------------------------------------------------------------------

WRAP_WAIT = 160


def long_desc(sc, tag):
    return sn.build_desc(sc, dict(streams="full", symbols=4, roots=list(range(1, 9)), ncs=13,
                                  shifts=8), tag)


def duplicate_row(sc, occ):
    """Beats of a packet with its first row sent twice, dropped with ROW_DUP."""
    beats = sc.beats_of(occ)
    row = occ.desc.row_beats
    return [list(b) for b in beats[:row]] + [list(b) for b in beats]


def scenario_wrap(sc, mode, warm):
    """Jobs of contexts 0, 2 and 0 ahead of a dropped occasion B of context 1.

    warm occasions of context 0 are reported first, which places the head of
    the job queue. B's error report waits behind the long occasion, when
    context 1 aborts B (mode abort) or is reset (mode reset).
    """
    cs.ctx_setup(sc, contexts=(0, 1, 2))
    tags = sn.Tags(0x70)
    sc.use(0)
    for _ in range(warm):
        occ = sc.push("warm", cc.small(sc, tags.next()), expect_reason=0)
        cs.send(sc, occ)
    cs.wait_all(sc, 0)

    first = sc.push("first", long_desc(sc, tags.next()), expect_reason=0)
    sc.use(2)
    waiting = sc.push("waiting", cc.small(sc, tags.next()), expect_reason=0)
    sc.use(0)
    second = sc.push("second", cc.small(sc, tags.next()), expect_reason=0)
    sc.use(1)
    dropped = sc.push("dropped", sn.small_desc(sc, tags.next(), streams=1, symbols=2),
                      expect_reason=0)

    # processing order: first, waiting (aborted), second, dropped
    cs.send(sc, first)
    cs.source_reached(sc)
    sc.use(2)
    assert sc.abort(waiting.desc.tag, ordered=True) is waiting.entry
    cs.send(sc, second)
    sc.send(duplicate_row(sc, dropped), gap_max=0)
    assert dropped.entry.result.status == lm.STATUS_ROW_DUP
    cs.source_reached(sc)
    sc.wait(WRAP_WAIT)

    sc.use(1)
    if mode == "abort":
        assert sc.abort(dropped.desc.tag) is dropped.entry
        cs.wait_all(sc, 0, 1, 2)
        sc.read(st.REG_IRQ_STATUS, 0, st.IRQ_ABORT_MISS)
        return 0

    sc.context_reset(1)
    sc.context_reset_done(1)
    sc.read(st.REG_IRQ_STATUS, 0)
    cs.ring_again(sc, 1)
    again = sc.push("again", sn.small_desc(sc, dropped.desc.tag, streams=1, symbols=2),
                    expect_reason=0)
    cs.wait_all(sc, 0, 2)
    cs.send(sc, again)
    cs.wait_all(sc, 1)
    # a report of an ended occasion would land in the ring after the new one
    sc.wait(4000)
    records = lm.report_records(again.entry.result, again.desc.tag, again.entry.seq)
    sc.read(st.REG_RING_PROD, len(records))
    return 0


def test_wrap(runner, kind):
    """The abort or reset of scenario_wrap with 0 to 3 occasions ahead of it."""
    bad = []
    for warm in range(4):
        try:
            runner.run(f"warm{warm}", scenario_wrap, kind, warm)
        except Failure as failure:
            bad.append(f"{warm} occasions ahead: {failure}")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Context reset on every cycle of the detector's work
# ----------------------------------------------------------------------------

KILL_TAG = 0x90
# reset offsets from the last beat that met a bank opening or a scan start,
# every one that an every-cycle sweep found without the kill hold of lnt_det
KILL_CENTRES = {16: (1885, 2013, 2023, 2387, 2751), 4: (1814, 1942, 1952, 2316, 2680)}
KILL_DENSE = 32
KILL_SPARSE = 13
KILL_FIRST = 200


def kill_desc(sc, tag):
    return sn.build_desc(sc, dict(streams=1, symbols=6, ncoh=3, roots=[17, 55, 101], ncs=13,
                                  shifts=10, preambles=30, window=15, bypass=1), tag)


def scenario_kill(sc, reset_at):
    """Occasion X of context 0 reset with its setup phase in cycle reset_at, then Y.

    Y is an occasion of context 1, or of context 0 in a one-context build.
    Without reset_at X is reported and Y follows it.
    """
    single = lm.NUM_CONTEXTS == 1
    cs.ctx_setup(sc, contexts=(0,) if single else (0, 1))
    sc.use(0)
    desc = kill_desc(sc, KILL_TAG)
    killed = sc.push("killed", desc, sn.random_signal(sc.rng, desc, 10.0, ues=3),
                     expect_reason=0)
    if reset_at is None:
        cs.send(sc, killed)
        cs.wait_all(sc, 0)
    else:
        cc.arm_reset(sc, 0)
        cc.lock(sc)
        cs.send(sc, killed)
        cc.timed_reset(sc, 0, reset_at)
        cc.free(sc)
        sc.context_reset_done(0)
        sc.read(st.REG_IRQ_STATUS, 0)
        if single:
            cs.ring_again(sc, 0)

    later_ctx = 0 if single else 1
    sc.use(later_ctx)
    later = sc.push("later", cc.small(sc, KILL_TAG + 1), expect_reason=0)
    cs.send(sc, later)
    cs.wait_all(sc, later_ctx)
    return 0


def test_reset_kill(runner, step=KILL_SPARSE, first=KILL_FIRST, last=None):
    """Resets every step cycles from first to last and every cycle around the centres.

    last defaults to 100 cycles short of X's first write response.
    """
    out = runner.run("find", scenario_kill, None, plusargs=["+trace_beats"])
    end = last_beat(out, 0, KILL_TAG)
    responses = [c for c in cc.b_handshakes(out) if c > end]
    if not responses:
        raise Failure("no report of X")
    reported = responses[0] - end
    centres = KILL_CENTRES[runner.streams]
    print(f"X: last beat in cycle {end}, first write response {reported} cycles later")
    if max(centres) + KILL_DENSE + 100 > reported:
        raise Failure(f"X is reported {reported} cycles after its last beat, before the window")
    if last is None:
        last = reported - 101
    offsets = set(range(first, last + 1, step))
    for centre in centres:
        offsets |= set(range(centre - KILL_DENSE, centre + KILL_DENSE + 1))
    offsets = sorted(offset for offset in offsets if first <= offset <= last)
    if not offsets:
        raise Failure(f"no reset offset from {first} to {last}")

    bad = []
    for offset in offsets:
        label = f"reset{offset}"
        access = end + offset
        try:
            out = runner.run(label, scenario_kill, access - 1, plusargs=["+trace_beats"])
        except Failure as failure:
            bad.append(f"reset {offset} cycles after the last beat: {failure}")
            continue
        if last_beat(out, 0, KILL_TAG) != end:
            raise Failure(f"run {label}: the last beat moved, so the alignment is lost")
        if f"context 0 reset: access phase in cycle {access}" not in out:
            raise Failure(f"run {label}: CMD.RESET not in cycle {access}")
    print(f"{len(offsets)} reset offsets from {offsets[0]} to {offsets[-1]}, {len(bad)} failed")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Pushes after a context reset with the pool full
# ----------------------------------------------------------------------------

# cycles from the last beat of context 1's occasion to its reset, up to its
# last detector scan with the occasion behind it already in the detector
POOL_WAITS = (6000, 14000, 20000)


def scenario_pool(sc, wait):
    """Context 1 reset while the detector works on its 64-root occasion, then four pushes.

    Context 0's long occasion follows in the other buffer half, and contexts
    0, 2 and 3 hold the other 12 entries of the pool.
    """
    cs.ctx_setup(sc)
    tags = sn.Tags(0xA0)
    sc.use(1)
    target = sc.push("target", sn.build_desc(sc, dict(streams=1, symbols=2,
                                                      roots=list(range(1, 65)), ncs=13,
                                                      shifts=1, preambles=64), tags.next()),
                     expect_reason=0)
    for _ in range(3):
        sc.push("held", cc.small(sc, tags.next()), expect_reason=0)
    sc.use(0)
    behind = sc.push("behind", long_desc(sc, tags.next()), expect_reason=0)
    for ctx, count in ((0, 3), (2, 4), (3, 4)):
        sc.use(ctx)
        for _ in range(count):
            sc.push("held", cc.small(sc, tags.next()), expect_reason=0)
    sc.read_global(st.GLOBAL_STATUS, lm.QUEUE_DEPTH << 4, cc.STATUS_QUEUE_COUNT)

    cs.send(sc, target)
    mark = sc.keys
    sc.keys += 1
    sc.source_mark(mark)
    cs.send(sc, behind)
    sc.wait_source(mark)
    sc.wait(wait)
    sc.context_reset(1)
    sc.context_reset_done(1)

    sc.use(1)
    # the model's count holds 12 entries of the other contexts and the new ones
    pushed = [sc.push("again", cc.small(sc, tags.next())) for _ in range(4)]
    assert all(occ.entry is not None for occ in pushed), "the model refuses a push"
    cs.ring_again(sc, 1)
    for occ in pushed:
        cs.send(sc, occ)
    cs.wait_all(sc, 1)

    # the occasion behind is reported, then the held entries are ended
    sc.use(0)
    sc.wait_reports(1, 0)
    for ctx in (0, 2, 3):
        sc.context_reset(ctx)
        sc.context_reset_done(ctx)
    return 0


def test_reset_pool(runner):
    bad = []
    for wait in POOL_WAITS:
        try:
            runner.run(f"wait{wait}", scenario_pool, wait)
        except Failure as failure:
            bad.append(f"reset {wait} cycles after the last beat: {failure}")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Pushes after a context reset with its job behind another context's
# ----------------------------------------------------------------------------

FULL_TAG = 0xB0
# cycles that the four pushes and the fall of RESETTING take, with a margin
FULL_PUSHES = 300
# reset before context 0's buffer half is freed, while the correlator works on it
FULL_EARLY = 200


def roots_desc(sc, tag):
    return sn.build_desc(sc, dict(streams=1, symbols=2, roots=list(range(1, 65)), ncs=13,
                                  shifts=1, preambles=64), tag)


def fill_pool(sc, tags, lead):
    """lead(ctx, tag) and three small descriptors in contexts 0 and 1, four in 2 and 3.

    Every context holds its quota of 4, so the pool is full. Returns the two
    lead occasions and the small ones of each context.
    """
    leads = []
    held = {}
    for ctx in range(4):
        sc.use(ctx)
        if ctx < 2:
            leads.append(lead(ctx, tags.next()))
        held[ctx] = [sc.push("held", cc.small(sc, tags.next()), expect_reason=0)
                     for _ in range(3 if ctx < 2 else 4)]
    sc.read_global(st.GLOBAL_STATUS, lm.QUEUE_DEPTH << 4, cc.STATUS_QUEUE_COUNT)
    sc.read(st.REG_STATUS, st.STATUS_QUEUE_FULL, st.STATUS_QUEUE_FULL, ctx=1)
    return leads, held


def scenario_full_pool(sc, wait):
    """Context 0's 64-root occasion ahead of context 1's, then context 1 reset and four pushes.

    Every context holds its quota of 4, so the pool is full. The held
    packets of contexts 0, 2 and 3 follow at once, and the first of them
    enters when context 0's buffer half is freed. The reset comes wait cycles
    after the last beat of context 1's occasion, and without wait context 1
    is not reset and its held packets are sent last.
    """
    cs.ctx_setup(sc)
    tags = sn.Tags(FULL_TAG)
    names = ("ahead", "target")
    leads, held = fill_pool(
        sc, tags, lambda ctx, tag: sc.push(names[ctx], roots_desc(sc, tag), expect_reason=0))
    ahead, target = leads

    # processing order: ahead, target, then the held packets
    cs.send(sc, ahead)
    cs.send(sc, target)
    mark = sc.keys
    sc.keys += 1
    sc.source_mark(mark)
    for ctx in (0, 2, 3):
        for occ in held[ctx]:
            cs.send(sc, occ)
    sc.wait_source(mark)
    if wait is None:
        for occ in held[1]:
            cs.send(sc, occ)
        return 0

    sc.wait(wait)
    sc.context_reset(1)
    sc.context_reset_done(1)

    # the 12 entries of contexts 0, 2 and 3 leave room for context 1's quota
    sc.use(1)
    room = min(sc.block.quotas[1], lm.QUEUE_DEPTH - sc.block.queued())
    assert room == 4, "the model admits no full quota"
    again = [sc.push("again", cc.small(sc, tags.next()), expect_reason=0) for _ in range(room)]
    cs.ring_again(sc, 1)
    for occ in again:
        cs.send(sc, occ)
    return 0


def first_beat(output, ctx, tag):
    """Cycle of the first beat of a packet."""
    found = re.search(rf"^beat (\d+) context {ctx} stream \d+ symbol \d+ tag {tag} ", output,
                      re.MULTILINE)
    if not found:
        raise Failure(f"no beat of tag {tag} in context {ctx}")
    return int(found[1])


def host_cycle(output, line):
    """Cycle in which the host started the last of its lines equal to line."""
    found = re.findall(rf"^host (\d+) {re.escape(line)}$", output, re.MULTILINE)
    if not found:
        raise Failure(f"no host line {line}")
    return int(found[-1])


def test_reset_full_pool(runner):
    """Context 1 reset before and after context 0's buffer half is freed, found by a first run.

    The late reset leaves context 0's occasion in the detector alone, with
    context 1's job behind it, and the four pushes end before context 0's
    first write response.
    """
    target_tag = FULL_TAG + 4
    out = runner.run("find", scenario_full_pool, None, plusargs=["+trace_beats"])
    end = last_beat(out, 1, target_tag)
    freed = first_beat(out, 0, FULL_TAG + 1)
    reported = next((c for c in cc.b_handshakes(out) if c > end), None)
    if reported is None or not end < freed < reported - FULL_PUSHES:
        raise Failure(f"context 0 is freed in cycle {freed} and reported in cycle {reported}, "
                      f"no window after the last beat of context 1 in cycle {end}")
    print(f"context 1 last beat in cycle {end}, context 0 freed in cycle {freed} "
          f"and reported in cycle {reported}")

    resets = dict(early=freed - FULL_EARLY, late=(freed + reported - FULL_PUSHES) // 2)
    bad = []
    for label, cycle in resets.items():
        try:
            out = runner.run(label, scenario_full_pool, cycle - end - 4,
                             plusargs=["+trace_beats", "+trace_host"])
        except Failure as failure:
            bad.append(f"{label} reset in cycle {cycle}: {failure}")
            continue
        access = int(re.search(r"^context 1 reset: access phase in cycle (\d+)$", out,
                               re.MULTILINE)[1])
        # the ring of context 1 is set up again right after the last push
        pushed = host_cycle(out, f"RING {cs.ring_base(1):010x} 1024 1")
        first = next(c for c in cc.b_handshakes(out) if c > end)
        print(f"run {label}: reset in cycle {access}, pushes done in cycle {pushed}, "
              f"context 0 reported in cycle {first}")
        if (access < freed) != (label == "early") or not access < pushed < first:
            raise Failure(f"run {label}: the reset and pushes are not placed as intended")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Pushes after a context reset with the pool full, over the life of X
# ----------------------------------------------------------------------------

SWEEP_TAG = 0xC0
SWEEP_ROOTS = {16: 64, 4: 16}
SWEEP_MODES = ("behind", "ahead", "dropped")
# the first run releases the packets SWEEP_RELEASE cycles into the bus hold
SWEEP_RELEASE = 40
SWEEP_OWNED = (1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 144, 233, 377)
TAG_LONG, TAG_TARGET, TAG_HELD = SWEEP_TAG, SWEEP_TAG + 4, SWEEP_TAG + 1


def sweep_desc(sc, tag, roots):
    return sn.build_desc(sc, dict(streams=1, symbols=2, roots=list(range(1, roots + 1)), ncs=13,
                                  shifts=1, preambles=roots), tag)


def scenario_pool_sweep(sc, mode, roots, release_at=None, reset_at=None, settled=False):
    """Long occasions L of context 0 and X of context 1 with the pool full, then context 1 reset.

    mode behind sends L's packet and then X's, ahead sends X's first, and
    dropped sends L's and then X's with its first row twice (ROW_DUP). The
    held packets of contexts 0, 2 and 3 follow. The packets are released in
    cycle release_at, and CMD.RESET of context 1 is set up in cycle reset_at.
    Context 1 then pushes its quota again, with the tags of the ended
    occasions. Without reset_at context 1 is not reset and its held packets
    are sent last. settled says that X's packet has ended before the reset,
    so context 1 must read IDLE once RESETTING has fallen.
    """
    cs.ctx_setup(sc)
    tags = sn.Tags(SWEEP_TAG)
    names = ("long", "target")

    def lead(ctx, tag):
        desc = sweep_desc(sc, tag, roots)
        return sc.push(names[ctx], desc, sn.random_signal(sc.rng, desc, 10.0, ues=3),
                       expect_reason=0)

    leads, held = fill_pool(sc, tags, lead)
    long_occ, target = leads

    # every packet waits for the timed release
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    if reset_at is not None:
        cc.arm_reset(sc, 1)
    cc.lock(sc)
    sc.host.append(f"TSIG {release_at or f'+{SWEEP_RELEASE}'} {key}")
    first, second = (target, long_occ) if mode == "ahead" else (long_occ, target)
    for occ in (first, second):
        if occ is target and mode == "dropped":
            sc.send(duplicate_row(sc, occ), gap_max=0)
            assert occ.entry.result.status == lm.STATUS_ROW_DUP
        else:
            cs.send(sc, occ)
    for ctx in (0, 2, 3):
        for occ in held[ctx]:
            cs.send(sc, occ)
    if reset_at is None:
        cc.free(sc)
        for occ in held[1]:
            cs.send(sc, occ)
        sc.use(0)
        cs.service_orders(sc)
        return 0
    cc.timed_reset(sc, 1, reset_at)
    cc.free(sc)
    sc.context_reset_done(1)

    # reset state of context 1
    sc.use(1)
    mask = (cc.STATUS_QUEUE_COUNT | st.STATUS_QUEUE_FULL | st.STATUS_RESETTING
            | st.STATUS_HALTED | st.STATUS_RING_FULL | st.STATUS_WRITER_BUSY)
    if settled:
        mask |= st.STATUS_IDLE
    sc.read(st.REG_STATUS, mask & st.STATUS_IDLE, mask)
    sc.read(st.REG_DISCARDS, sc.block.contexts[1].discards)
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.read(st.REG_RING_PROD, 0)
    sc.read(st.REG_CTRL, 1)

    # the whole quota again, with the tags of the ended occasions
    cs.ring_again(sc, 1)
    quota = sc.block.quotas[1]
    assert min(quota, lm.QUEUE_DEPTH - sc.block.queued()) == quota, "the model refuses a push"
    again = [sc.push("again", cc.small(sc, occ.desc.tag), expect_reason=0)
             for occ in [target] + held[1]]
    sc.read(st.REG_STATUS, st.STATUS_QUEUE_FULL | (quota << 4),
            st.STATUS_QUEUE_FULL | cc.STATUS_QUEUE_COUNT)
    for occ in again:
        cs.send(sc, occ)
    sc.use(0)
    cs.service_orders(sc)
    return 0


def report_bursts(output, ctx, after):
    """AW and last B cycles of the first report of a ring addressed after a cycle.

    The report is taken as the bursts up to the first one of sixteen
    records or less, which ends it unless it fills a whole burst.
    """
    found = [b for b in pr.bursts(output) if pr.ring_of(b["addr"]) == ctx and b["aw"] > after]
    if not found:
        raise Failure(f"no report of context {ctx} after cycle {after}")
    report = []
    for burst in found:
        report.append(burst)
        if burst["len"] < 15:
            break
    if report[-1]["b"] is None:
        raise Failure(f"the report of context {ctx} after cycle {after} has no last response")
    return report[0]["aw"], report[-1]["b"]


def spread(low, high, count):
    """count cycles spread evenly from low to high."""
    if high <= low:
        return [low]
    return sorted({low + (high - low) * index // (count - 1) for index in range(count)})


def pool_sweep_plan(output, mode):
    """(stage, access phase) of every run, from the events of the first run."""
    x_first = first_beat(output, 1, TAG_TARGET)
    x_last = last_beat(output, 1, TAG_TARGET)
    l_first = first_beat(output, 0, TAG_LONG)
    l_last = last_beat(output, 0, TAG_LONG)
    freed = first_beat(output, 0, TAG_HELD)
    l_report = report_bursts(output, 0, l_last)
    x_report = report_bursts(output, 1, x_last)
    print(f"mode {mode}: X beats {x_first} to {x_last}, L beats {l_first} to {l_last}, "
          f"held packets from {freed}, L's report addressed in {l_report[0]} and answered in "
          f"{l_report[1]}, X's report addressed in {x_report[0]} and answered in {x_report[1]}")

    plan = []
    row = lm.ROW_BEATS[0]
    if mode == "behind":
        if not x_last < freed < l_report[0] < x_report[0]:
            raise Failure(f"mode {mode}: X is not held behind L")
        plan += [("X's packet open", c) for c in (x_first + 1, (x_first + x_last) // 2, x_last)]
        plan += [("X complete, L owns the datapath", x_last + d) for d in SWEEP_OWNED]
        plan += [("both in processing", c) for c in spread(x_last + 600, freed - 8, 12)]
        plan += [("L's half released", c) for c in range(freed - 4, freed + 5)]
        plan += [("X waits for the detector behind L", c)
                 for c in spread(freed + 16, l_report[0] - 16, 8)]
        plan += [("L's report written", c) for c in range(l_report[0] - 6, l_report[1] + 7)]
        plan += [("X in the correlator", c) for c in spread(l_report[1] + 16, x_report[0] - 16, 6)]
        plan += [("X's report written", c) for c in range(x_report[0] - 4, x_report[1] + 1)]
    elif mode == "ahead":
        if not x_last < l_first:
            raise Failure(f"mode {mode}: X's packet does not end before L's")
        plan += [("X's packet open", c) for c in (x_first + 1, (x_first + x_last) // 2, x_last)]
        plan += [("X complete, L's packet open", c) for c in spread(x_last + 1, l_last, 6)]
        plan += [("both in processing, L behind X", l_last + d) for d in SWEEP_OWNED]
        plan += [("X in the correlator, L behind it", c)
                 for c in spread(l_last + 600, x_report[0] - 16, 12)]
        plan += [("X's report written", c) for c in range(x_report[0] - 4, x_report[1] + 1)]
    else:
        drop = x_first + row
        if not (l_last < x_first and l_report[0] < x_report[0]):
            raise Failure(f"mode {mode}: X is not dropped behind L")
        plan += [("X dropped, rest discarded", c) for c in (drop + 1, drop + 2, drop + 4,
                                                            (drop + x_last) // 2, x_last)]
        plan += [("X's error report behind L in processing", c)
                 for c in spread(x_last + 1, l_report[0] - 16, 14)]
        plan += [("L's report written", c) for c in range(l_report[0] - 6, l_report[1] + 7)]
        plan += [("X's error report written", c)
                 for c in range(l_report[1] + 7, x_report[1] + 1)]
    events = dict(x_first=x_first, x_last=x_last, l_first=l_first)
    return plan, events


def test_reset_pool_sweep(runner):
    roots = SWEEP_ROOTS[runner.streams]
    bad = []
    total = 0
    for mode in SWEEP_MODES:
        out = runner.run(f"{mode}_find", scenario_pool_sweep, mode, roots,
                         plusargs=["+trace_beats"])
        release = int(re.search(r"^TIMED SIG (\d+) \d+$", out, re.MULTILINE)[1])
        plan, events = pool_sweep_plan(out, mode)
        failed = []
        for stage, access in plan:
            label = f"{mode}_reset{access - events['x_first']:+d}"
            settled = access > events["x_last"]
            try:
                out = runner.run(label, scenario_pool_sweep, mode, roots, release, access - 1,
                                 settled, plusargs=["+trace_beats"])
            except Failure as failure:
                failed.append(f"mode {mode}, {stage}, access phase {access}: {failure}")
                continue
            if first_beat(out, 1, TAG_TARGET) != events["x_first"] or (
                    access > events["l_first"]
                    and first_beat(out, 0, TAG_LONG) != events["l_first"]):
                raise Failure(f"run {label}: the first beats moved, so the alignment is lost")
            if f"context 1 reset: access phase in cycle {access}" not in out:
                raise Failure(f"run {label}: CMD.RESET not in cycle {access}")
        stages = sorted({stage for stage, _ in plan}, key=[s for s, _ in plan].index)
        for stage in stages:
            cycles = [access for name, access in plan if name == stage]
            lost = [c for c in cycles if any(f", access phase {c}:" in line for line in failed)]
            print(f"mode {mode}, {stage}: {len(cycles)} resets from cycle {cycles[0]} to "
                  f"{cycles[-1]}, {len(lost)} failed" + (f" (first {lost[0]})" if lost else ""))
        for line in failed[:1]:
            print(f"  {line}")
        total += len(plan)
        bad += failed
    print(f"{total} resets, {len(bad)} failed")
    if bad:
        raise Failure(f"{len(bad)} of {total} resets failed, first: {bad[0]}")


# ----------------------------------------------------------------------------
# Abort and context reset of an occasion whose job is held out of the detector
# ----------------------------------------------------------------------------

PENDING_TAG = 0xD0
# cycles from the correlator start of X to the abort, and from the abort to
# the reset, each with room for the flush to leave the sequencer's mask
PENDING_ABORT = 24
PENDING_RESET = 24
# the reset must end well before X's job would have been taken
PENDING_MARGIN = 200


def strong_signal():
    """One user clear of the threshold, so the occasion has detections."""
    return sn.Signal(ues=[sn.Ue(root_entry=0, shift=1, delay=2.0, snr_db=0.0)],
                     noise_rms=2.0 ** 11)


def scenario_pending(sc, abort_at=None, reset_at=None):
    """X of context 1 held out of the detector behind A of context 0, then aborted and reset.

    X is pushed first, so it holds entry 0. A is a 64-root occasion, and the
    four packets of context 2 behind it are dropped with ROW_DUP, so A and
    three error jobs fill the detector and the fourth waits in the job
    register. X's correlation starts when A's ends, while its job still
    waits. Context 1 aborts X in cycle abort_at and is reset in cycle
    reset_at, and Y, pushed after the reset, takes entry 0 again. Without
    reset_at the reset follows X's ABORTED report, and without abort_at X
    is reported and Y follows it.
    """
    cs.ctx_setup(sc, contexts=(0, 1, 2))
    tags = sn.Tags(PENDING_TAG)
    sc.use(1)
    target = sc.push("target", cc.small(sc, tags.next()), expect_reason=0)
    sc.use(0)
    ahead = sc.push("ahead", roots_desc(sc, tags.next()), expect_reason=0)
    sc.use(2)
    errors = [sc.push("error", cc.small(sc, tags.next()), expect_reason=0) for _ in range(4)]

    # processing order: A, the four dropped occasions of context 2, X
    cs.send(sc, ahead)
    for occ in errors:
        sc.send(duplicate_row(sc, occ), gap_max=0)
        assert occ.entry.result.status == lm.STATUS_ROW_DUP
    cs.source_reached(sc)
    if reset_at is not None:
        cc.arm_reset(sc, 1)
    cc.lock(sc)
    cs.send(sc, target)
    if abort_at is not None:
        cc.timed_write(sc, abort_at, cc.cmd_address(1),
                       st.CMD_ABORT | ((target.desc.tag & 0xFF) << 8))
        assert sc.block.abort(target.desc.tag, 1, ordered=True) is target.entry
        if reset_at is not None:
            cc.timed_reset(sc, 1, reset_at)
    cc.free(sc)
    sc.use(1)
    if abort_at is not None:
        if reset_at is None:
            sc.wait_reports(1, 1)
            sc.context_reset(1)
        sc.context_reset_done(1)
        sc.read(st.REG_IRQ_STATUS, 0)
        cs.ring_again(sc, 1)
    else:
        cs.wait_all(sc, 1)

    desc = cc.small(sc, tags.next())
    later = sc.push("later", desc, strong_signal(), expect_reason=0)
    cs.send(sc, later)
    cs.wait_all(sc, 0, 1, 2)
    records = lm.report_records(later.entry.result, later.desc.tag, later.entry.seq)
    assert later.entry.result.status == lm.STATUS_OK and len(records) > 1, \
        "the model gives Y no detection"
    return 0


def job_events(output):
    """Correlator starts, jobs in and out, flushes and pending bits as (kind, cycle, values)."""
    events = []
    patterns = (("corr", r"corr start (\d+) entry (\d+)"),
                ("in", r"job in (\d+) entry (\d+) ctx (\d+) status (\d+)"),
                ("out", r"job out (\d+) entry (\d+) (start|drop)"),
                ("flush", r"det flush (\d+) entry (\d+)"),
                ("pending", r"pending (\d+) ([0-9a-f]+)"))
    for line in output.splitlines():
        for kind, pattern in patterns:
            found = re.fullmatch(pattern, line.strip())
            if found:
                events.append((kind, int(found[1]), found.groups()[1:]))
    return events


def first_event(events, kind, entry):
    return next((cycle for event_kind, cycle, values in events
                 if event_kind == kind and int(values[0]) == entry), None)


def test_pending(runner):
    """Abort of X after its correlator start and reset of its context before its job is taken.

    A first run finds X's correlator start and the cycles in which A's report
    starts and X's job enters the detector. The second run places the abort
    and the reset between them, and the testbench judges Y, which reuses
    X's entry, against the model.
    """
    out = runner.run("find", scenario_pending, plusargs=["+trace_jobs"])
    events = job_events(out)
    target, ahead = 0, 1
    started = first_event(events, "corr", target)
    ahead_out = first_event(events, "out", ahead)
    jobbed = first_event(events, "in", target)
    if None in (started, ahead_out, jobbed):
        raise Failure("the first run lacks X's correlator start, A's report start or X's job")
    print(f"X's correlator starts in cycle {started}, A's report starts in cycle {ahead_out}, "
          f"X's job enters in cycle {jobbed}")
    abort_access = started + PENDING_ABORT
    reset_access = abort_access + PENDING_RESET
    if not started < ahead_out <= jobbed or reset_access + PENDING_MARGIN > jobbed:
        raise Failure("X's job is not held out of the detector after its correlator start")

    try:
        out = runner.run("abort_reset", scenario_pending, abort_access - 1, reset_access - 1,
                         plusargs=["+trace_jobs"])
        verdict = None
    except Failure as failure:
        verdict = failure
        out = (runner.directory / "abort_reset" / "sim.log").read_text()

    # placement, read from the run whatever its verdict
    events = job_events(out)
    if first_event(events, "corr", target) != started:
        raise Failure("X's correlator start moved, so the alignment is lost")
    if f"context 1 reset: access phase in cycle {reset_access}" not in out:
        raise Failure(f"CMD.RESET not in cycle {reset_access}")
    jobs = [(cycle, int(values[1]), int(values[2])) for kind, cycle, values in events
            if kind == "in" and int(values[0]) == target and cycle > started]
    if len(jobs) != 1 or jobs[0][0] < reset_access or jobs[0][1:] != (1, lm.STATUS_OK):
        raise Failure(f"jobs of entry 0 after X's correlator start: {jobs}, only Y's expected")
    reused = jobs[0][0]
    flushed = first_event(events, "flush", target)
    pending = [(cycle, int(values[0], 16)) for kind, cycle, values in events
               if kind == "pending" and cycle < reused]
    held = bool(pending) and pending[-1][1] & (1 << target)
    flush = "no flush of X" if flushed is None else f"X's flush in cycle {flushed}"
    print(f"{flush}, Y's job entered in cycle {reused} with the pending bit of entry 0 "
          f"{'set' if held else 'clear'}")
    if verdict is not None:
        raise verdict


# ----------------------------------------------------------------------------
# The abort and reset of X swept over its correlator start and its job
# ----------------------------------------------------------------------------

# abort offsets, every cycle, from X's correlator start and its job in the first run
REUSE_CORR = range(-3, 5)
REUSE_JOB = range(-10, 4)
# reset offsets from the job take, each 24 cycles after its abort
REUSE_LATE_RESET = range(-6, 2)
# cycles from the access phase of the abort to that of the reset, 2 being the
# next transfer that the bus allows, and None for a reset after X's report
REUSE_DISTANCES = (2, 24, None)
# reset distances after an abort that set the pending bit of X's entry
REUSE_HELD = range(2, 11)
REUSE_COARSE = 48
# the last abort must come this long before X's report starts, so it cannot miss
REUSE_MARGIN = 64
# Y is pushed after X, A and the four dropped occasions
REUSE_Y_TAG = PENDING_TAG + 6


def reuse_plan(started, jobbed):
    """(stage, abort access, reset distance) of every run, without repeats."""
    plan = [("correlator start", started + offset, distance)
            for offset in REUSE_CORR for distance in REUSE_DISTANCES]
    plan += [("job taken", jobbed + offset, distance)
             for offset in REUSE_JOB for distance in REUSE_DISTANCES]
    plan += [("reset at the job take", jobbed + offset - 24, 24) for offset in REUSE_LATE_RESET]
    coarse = [started - REUSE_COARSE] + spread(started + 16, jobbed - 16, 3)
    coarse.append(jobbed + REUSE_COARSE)
    plan += [("coarse", abort, distance) for abort in coarse for distance in REUSE_DISTANCES]
    unique = {}
    for stage, abort, distance in plan:
        unique.setdefault((abort, distance), (stage, abort, distance))
    return list(unique.values())


def reuse_facts(output, found, abort, distance):
    """What one run did around the abort and the reset, read from its trace.

    Raises Failure when the run does not follow the first one up to the
    abort's setup phase or misses one of its writes.
    """
    events = job_events(output)
    if [e for e in events if e[1] < abort - 1] != [e for e in found if e[1] < abort - 1]:
        raise Failure(f"the trace before the abort in cycle {abort} differs from the first run")
    if not re.search(rf"^TIMED W {abort - 1} [0-9a-f]+ [0-9a-f]+ 0$", output, re.MULTILINE):
        raise Failure(f"CMD.ABORT not in cycle {abort}")
    access = re.search(r"^context 1 reset: access phase in cycle (\d+)$", output, re.MULTILINE)
    if not access or distance is not None and int(access[1]) != abort + distance:
        raise Failure(f"CMD.RESET not {distance} cycles after the abort")
    reset = int(access[1])
    cut = re.search(r"^context 1 reset: (\d+) expected reports cut off$", output, re.MULTILINE)
    if distance is None and (not cut or cut[1] != "0"):
        raise Failure("the reset was set up before X's report was taken")
    written = [b for b in pr.bursts(output) if distance is not None
               and pr.ring_of(b["addr"]) == 1 and abort - 1 <= b["aw"] < reset]

    target = 0
    jobs = [(cycle, int(values[1]), int(values[2])) for kind, cycle, values in events
            if kind == "in" and int(values[0]) == target]
    y_end = last_beat(output, 1, REUSE_Y_TAG)
    stale = [job for job in jobs if reset < job[0] <= y_end and job[1] == 1]
    reused = next((cycle for cycle, ctx, status in jobs
                   if cycle > y_end and (ctx, status) == (1, lm.STATUS_OK)), None)
    flushes = [cycle for kind, cycle, values in events
               if kind == "flush" and int(values[0]) == target and cycle >= abort - 1]
    pending = [cycle for kind, cycle, values in events
               if kind == "pending" and cycle >= abort - 1 and int(values[0], 16) & 1 << target]
    return dict(reset=reset, taken=any(cycle <= abort for cycle, _, _ in jobs), reused=reused,
                stale=len(stale), flushed=bool(flushes),
                pending=bool(pending), written=bool(written))


def reuse_line(facts):
    if facts["taken"] is None:
        return f"trace not read ({facts['problem']})"
    return (f"X's job {'taken' if facts['taken'] else 'not taken'} at the abort, "
            f"flush {'seen' if facts['flushed'] else 'not seen'}, pending bit "
            f"{'set' if facts['pending'] else 'never set'}, {facts['stale']} jobs of X after "
            f"the reset" + (", ring 1 written before the reset" if facts["written"] else ""))


def reuse_runs(runner, found, started, plan):
    """Runs of the plan as (stage, abort, distance, facts, verdict)."""
    results = []
    for stage, abort, distance in plan:
        after = "reported" if distance is None else f"reset{distance}"
        label = f"abort{abort - started:+d}_{after}"
        reset_at = None if distance is None else abort + distance - 1
        try:
            out = runner.run(label, scenario_pending, abort - 1, reset_at,
                             plusargs=["+trace_jobs", "+trace_beats"])
            verdict = None
        except Failure as failure:
            verdict = failure
            log = runner.directory / label / "sim.log"
            out = log.read_text() if log.exists() else ""
        try:
            facts = reuse_facts(out, found, abort, distance)
        except Failure as problem:
            # a failed run may stop before its writes, so its verdict stands
            if verdict is None:
                raise
            facts = dict(reset=None, taken=None, reused=None, stale=0, flushed=None,
                         pending=None, written=None, problem=problem)
        if verdict is None and facts["reused"] is None:
            verdict = Failure(f"run {label}: Y's job does not enter entry 0 after the reset")
        print(f"  {stage}, abort in cycle {abort}, reset in cycle {facts['reset']}: "
              f"{reuse_line(facts)}")
        results.append((stage, abort, distance, facts, verdict))
    return results


def test_pending_sweep(runner):
    """X aborted on every cycle around its correlator start and its job, then reset.

    A first run finds X's correlator start, the cycle in which its job
    enters the detector and that of its report start. Every later run aborts
    X and resets context 1 2 or 24 cycles later or after X's report, and the
    testbench judges against the model that X's report, when it is taken
    before the reset, is ABORTED and that Y, in X's entry, is reported OK
    with its detections. Where an abort left the pending bit of X's entry
    set, the reset is then placed on every cycle after that abort.
    """
    found_out = runner.run("find", scenario_pending, plusargs=["+trace_jobs", "+trace_beats"])
    found = job_events(found_out)
    target = 0
    started = first_event(found, "corr", target)
    jobbed = first_event(found, "in", target)
    reported = first_event(found, "out", target)
    if None in (started, jobbed, reported):
        raise Failure("the first run lacks X's correlator start, job or report start")
    if last_beat(found_out, 1, REUSE_Y_TAG) < reported:
        raise Failure("Y's packet ends before X's report starts in the first run")
    print(f"X's correlator starts in cycle {started}, its job enters in cycle {jobbed} and "
          f"its report starts in cycle {reported}")
    plan = reuse_plan(started, jobbed)
    latest = max(abort for _, abort, _ in plan)
    if not started < jobbed < reported or latest + REUSE_MARGIN > reported:
        raise Failure(f"an abort up to cycle {latest} can meet X's report start")
    results = reuse_runs(runner, found, started, plan)

    # the reset on every cycle while the pending bit can be held
    held = sorted({abort for _, abort, _, facts, _ in results if facts["pending"] is True})
    done = {(abort, distance) for _, abort, distance, _, _ in results}
    extra = [("reset after a pending bit", abort, distance)
             for abort in held for distance in REUSE_HELD if (abort, distance) not in done]
    if not held:
        print("no abort left the pending bit of X's entry set")
    results += reuse_runs(runner, found, started, extra)

    for stage in dict.fromkeys(result[0] for result in results):
        mine = [(facts, verdict) for name, _, _, facts, verdict in results if name == stage]
        waiting = sum(facts["taken"] is False for facts, _ in mine)
        pending = sum(facts["pending"] is True for facts, _ in mine)
        stale = sum(facts["stale"] > 0 for facts, _ in mine)
        lost = sum(verdict is not None for _, verdict in mine)
        print(f"{stage}: {len(mine)} runs, {waiting} with X's job not taken at the abort, "
              f"{pending} with the pending bit set, {stale} with a job of X after the reset, "
              f"{lost} failed")
    failed = [f"{stage}, abort in cycle {abort}, reset in cycle {facts['reset']}, "
              f"{reuse_line(facts)}: {verdict}"
              for stage, abort, _, facts, verdict in results if verdict is not None]
    intended = sum(result[3]["taken"] is False for result in results)
    print(f"{len(results)} runs, {intended} reached the intended order, {len(failed)} failed")
    for line in failed[:3]:
        print(f"  {line}")
    if not intended:
        raise Failure("no run aborted X before its job was taken")
    if failed:
        raise Failure(f"{len(failed)} of {len(results)} runs failed, first: {failed[0]}")


TESTS = {
    "flush_wrap": lambda runner: test_wrap(runner, "abort"),
    "reset_wrap": lambda runner: test_wrap(runner, "reset"),
    "reset_kill": test_reset_kill,
    "reset_pool": test_reset_pool,
    "reset_full_pool": test_reset_full_pool,
    "reset_pool_sweep": test_reset_pool_sweep,
    "pending_reuse": test_pending,
    "pending_sweep": test_pending_sweep,
}


def main():
    parser = cc.case_parser(TESTS)
    parser.add_argument("--contexts", type=int, default=lm.NUM_CONTEXTS)
    # reset offsets of reset_kill, --step 1 for every cycle
    parser.add_argument("--step", type=int, default=KILL_SPARSE)
    parser.add_argument("--first", type=int, default=KILL_FIRST)
    parser.add_argument("--last", type=int)
    args = parser.parse_args()
    lm.set_num_contexts(args.contexts)
    params = [] if args.contexts == 4 else [f"NUM_CONTEXTS={args.contexts}"]
    runner = cc.case_runner(args, "top_ctx_", params, Runner)
    if args.test == "reset_kill":
        return cc.run_test(runner, lambda: test_reset_kill(runner, args.step, args.first,
                                                           args.last))
    return cc.run_test(runner, lambda: TESTS[args.test](runner))


if __name__ == "__main__":
    sys.exit(main())
