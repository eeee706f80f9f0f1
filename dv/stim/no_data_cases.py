# ============================================================================
# no_data_cases.py : resets and aborts around outcomes decided without data
# ============================================================================
"""Top-level sweeps of CMD.RESET and CMD.ABORT of context 1 placed on every
cycle around the first beat that completes its older descriptors as
MISSING_DATA. A first run finds the beat at the ports, and every later run
moves only the register write. The vectors and reports come from the
bit-accurate model, and each offset is judged against sections 5.2 and 5.9
of the specification."""

import re
import sys
from dataclasses import dataclass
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

QUOTAS = [4, 12, 0, 0]
# (older descriptors, context of the one-beat packet dropped beside) of the
# idle and busy sweeps
RESET_VARIANTS = {False: ((1, None), (4, None), (4, 0), (0, 1)), True: ((1, None), (4, None))}
# the first run releases the decider's packet RELEASE_AT cycles into the bus
# hold, and every run holds the bus HOLD cycles past the release
RELEASE_AT = 40
HOLD = 400

# busy mode: context 0's occasion holds the processing order past the sweep
AHEAD = dict(streams="full", symbols=4, roots=[1, 2, 3, 4], ncs=13, shifts=8)
MARGIN = 200

DENSE = range(-3, 25)
SPARSE = (32, 48, 64, 96, 128, 160, 200, 300)

# ----------------------------------------------------------------------------
# Common steps
# ----------------------------------------------------------------------------


@dataclass
class Cast:
    """Occasions of a run and the source key that holds the decider's packet."""

    behind: object
    older: list
    decider: object
    key: int
    beside: object = None


def setup(sc, busy, tags, missing, beside=None):
    """Occasions of contexts 0 and 1; context 1 pushes missing descriptors, then the decider.

    beside names the context of an occasion whose one-beat packet is dropped
    right before the decider's first beat. In context 1 it is the oldest
    descriptor of the context.
    """
    cs.ctx_setup(sc, contexts=(0, 1), quotas=QUOTAS)
    sc.use(0)
    ahead = None
    if busy:
        desc = sn.build_desc(sc, AHEAD, tags.next())
        ahead = sc.push("ahead", desc, sn.random_signal(sc.rng, desc, 10.0, ues=2),
                        expect_reason=0)
    behind = sc.push("behind", cc.small(sc, tags.next()), expect_reason=0)
    dropped = None
    if beside == 0:
        dropped = sc.push("beside", cc.small(sc, tags.next()), expect_reason=0)
    sc.use(1)
    if beside == 1:
        dropped = sc.push("beside", cc.small(sc, tags.next()), expect_reason=0)
    older = [sc.push(f"missing{index}", cc.small(sc, tags.next()), expect_reason=0)
             for index in range(missing)]
    decider = sc.push("decider", cc.small(sc, tags.next()), expect_reason=0)
    if ahead is not None:
        cs.send(sc, ahead)
        cs.source_reached(sc)

    # every packet from here on waits for the timed release
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    return Cast(behind, older, decider, key, dropped)


def send_beside(sc, cast):
    """The packet dropped beside as one beat with TLAST.

    In context 0 the beat has a stream out of range (ROW_RANGE), in context 1
    it is the first beat of a row (ROW_LENGTH).
    """
    if cast.beside is None:
        return
    entry = cast.beside.entry
    data, tuser, _ = sc.beats_of(cast.beside)[0]
    if entry.ctx == 0:
        sc.send([[data, (tuser & ~0xF) | 3, 1]], gap_max=0)
        assert entry.result.status == lm.STATUS_ROW_RANGE
    else:
        sc.send([[data, tuser, 1]], gap_max=0)
        # discarded as a packet of a resetting context once the reset ended it
        assert entry.ended or entry.result.status == lm.STATUS_ROW_LENGTH


@dataclass
class Timing:
    """Cycles of the first run, where the sweep runs place their write."""

    release: int
    beat: int
    dropped: int = None


def release(sc, key, at):
    """Decider's packet released at the cycle of the first run.

    Cycles are absolute, because arming a context reset delays the hold.
    """
    cycle = f"+{RELEASE_AT}" if at is None else at.release
    sc.host.append(f"TSIG {cycle} {key}")


def hold_end(sc, at):
    cycle = f"+{RELEASE_AT + HOLD}" if at is None else at.release + HOLD
    cc.timed_read(sc, cycle, lm.page_address(None, st.GLOBAL_ID), st.ID_VALUE, 0xFFFFFFFF)
    cc.free(sc)


def first_beat(output, after):
    """First beat of context 1 without TLAST, the decider's, from a cycle on."""
    for m in re.finditer(r"^beat (\d+) context 1 .* last 0$", output, re.MULTILINE):
        if int(m[1]) >= after:
            return int(m[1])
    raise Failure("no beat of context 1 after the release")


def last_beats(output, after):
    """Cycles of the TLAST beats of both contexts from a cycle on."""
    return [int(m[1]) for m in re.finditer(r"^beat (\d+) context \d .* last 1$", output,
                                           re.MULTILINE) if int(m[1]) >= after]


def ring_cycles(output, ctx, after):
    """AW and B cycles of the bursts of a context's ring issued after a cycle."""
    found = [b for b in pr.bursts(output) if pr.ring_of(b["addr"]) == ctx and b["aw"] > after]
    return [b["aw"] for b in found], [b["b"] for b in found if b["b"] is not None]


def find_timing(output):
    m = re.search(r"^TIMED SIG (\d+) \d+$", output, re.MULTILINE)
    if not m:
        raise Failure("no timed release of the decider's packet")
    release = int(m[1])
    beat = first_beat(output, release)
    dropped = [cycle for cycle in last_beats(output, release) if cycle < beat]
    return Timing(release, beat, dropped[-1] if dropped else None)


def check_alignment(output, label, at, access):
    """The beat stayed in its cycle and the CMD write was set up in the cycle before access."""
    seen = find_timing(output)
    if seen != at:
        raise Failure(f"run {label}: release and first beat in cycles {seen.release} and "
                      f"{seen.beat}, wanted {at.release} and {at.beat}")
    writes = [cycle for cycle, addr, _, _ in cc.timed(output, "W") if addr == cc.cmd_address(1)]
    if writes != [access - 1]:
        raise Failure(f"run {label}: CMD writes set up in cycles {writes}, wanted {access - 1}")


def check_held(output, at):
    """Context 0's occasion is reported only after the sweep, so it holds context 1's reports."""
    ahead, _ = ring_cycles(output, 0, at.release)
    if not ahead or ahead[0] < at.beat + max(SPARSE) + MARGIN:
        raise Failure("context 0's occasion is reported inside the sweep, so context 1's "
                      "reports are not held")


# ----------------------------------------------------------------------------
# Context reset around the MISSING_DATA decision
# ----------------------------------------------------------------------------


def scenario_reset(sc, busy, missing, beside, at=None, offset=None):
    """CMD.RESET of context 1 with its access phase offset cycles after the decider's first beat.

    Without at the context is reset after its reports, and the run gives
    the cycle of the beat and of the reports.
    """
    tags = sn.Tags(0x30)
    cast = setup(sc, busy, tags, missing, beside)
    decider = cast.decider
    ended = [occ.desc.tag for occ in cast.older + [decider]]
    if beside == 1:
        ended.insert(0, cast.beside.desc.tag)
    if at is not None:
        cc.arm_reset(sc, 1)
    cc.lock(sc)
    release(sc, cast.key, at)
    # The beat of context 1's own dropped packet is taken ahead of the
    # decider's, so it is discarded already from a later access phase on.
    late = beside == 1 and at is not None and at.beat + offset + 1 <= at.dropped
    if not late:
        send_beside(sc, cast)
    if at is None:
        hold_end(sc, at)
        cs.send(sc, decider)
        cs.send(sc, cast.behind)
        cs.wait_all(sc, 1)
        sc.context_reset(1)
        sc.context_reset_done(1)
    else:
        # A first beat judged two or more cycles after the access phase is
        # discarded (section 5.6), one judged earlier completes the older
        # descriptors and opens the decider's packet before the reset ends them.
        if offset >= 0:
            cs.send(sc, decider)
        cc.timed_reset(sc, 1, at.beat + offset - 1)
        if late:
            send_beside(sc, cast)
        if offset < 0:
            cs.send(sc, decider)
        cs.send(sc, cast.behind)
        hold_end(sc, at)
        sc.context_reset_done(1)
    cs.source_reached(sc)

    # reset state of context 1, with the decider's packet counted when discarded
    sc.use(1)
    discards = sc.block.contexts[1].discards
    sc.read(st.REG_DISCARDS, discards)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_DISCARD if discards else 0)
    sc.write(st.REG_IRQ_STATUS, 0xFF)
    sc.read(st.REG_STATUS, 0, cc.STATUS_QUEUE_COUNT | st.STATUS_RESETTING)

    # the whole quota again, the ended tags first
    cs.ring_again(sc, 1)
    quota = QUOTAS[1]
    fresh = [tags.next() for _ in range(quota - len(ended))]
    pool = [sc.push("pool", cc.small(sc, tag), expect_reason=0) for tag in ended + fresh]
    sc.push("over", cc.small(sc, tags.next()), expect_reason=cc.REASON_QUEUE_FULL)
    sc.read(st.REG_STATUS, st.STATUS_QUEUE_FULL | (quota << 4),
            st.STATUS_QUEUE_FULL | cc.STATUS_QUEUE_COUNT)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)

    # the last one's packet completes the others as MISSING_DATA, held until
    # the refused push, because their commits would free entries
    sc.sync()
    cs.send(sc, pool[-1])
    cs.wait_all(sc, 0, 1)
    sc.use(0)
    cs.service_orders(sc)
    return 0


def sweep_reset(runner, busy, missing, beside):
    """Failures of the reset sweep with missing older descriptors, as text."""
    name = f"k{missing}" + {None: "", 0: "_beside", 1: "_own"}[beside]
    what = f"{missing} older" + {None: "", 0: ", context 0 dropped beside",
                                 1: ", its own oldest dropped beside"}[beside]
    out = runner.run(f"{name}_find", scenario_reset, busy, missing, beside,
                     plusargs=["+trace_beats"])
    at = find_timing(out)
    beat = at.beat
    aws, bs = ring_cycles(out, 1, beat)
    if len(bs) < missing + 1:
        raise Failure(f"{len(bs)} write responses of context 1 after the first beat, "
                      f"expected {missing + 1}")
    print(f"{what}: first beat of context 1 in cycle {beat}, its first report addressed in "
          f"cycle {aws[0]} and answered in cycle {bs[0]}")
    if beside is not None:
        if at.dropped is None:
            raise Failure(f"{what}: no one-beat packet ahead of the decider's first beat")
        print(f"{what}: the dropped beat taken in cycle {at.dropped}, the decider's first beat "
              f"{beat - at.dropped} cycles later")
    if busy:
        check_held(out, at)
        offsets = list(DENSE) + list(SPARSE)
    else:
        # no report of context 1 can commit before an access phase up to its first response
        offsets = list(range(DENSE.start, bs[0] - beat + 1))

    bad = []
    for offset in offsets:
        label = f"{name}_reset{offset:+d}"
        try:
            out = runner.run(label, scenario_reset, busy, missing, beside, at, offset,
                             plusargs=["+trace_beats"])
        except Failure as failure:
            bad.append(f"{what}, reset access phase {offset:+d} from the first beat: {failure}")
            continue
        check_alignment(out, label, at, beat + offset)
    print(f"{what}: {len(offsets)} reset offsets from {offsets[0]} to {offsets[-1]}, "
          f"{len(bad)} failed")
    return bad


def test_reset(runner, busy):
    bad = []
    for missing, beside in RESET_VARIANTS[busy]:
        bad += sweep_reset(runner, busy, missing, beside)
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Abort of the oldest descriptor around its MISSING_DATA decision
# ----------------------------------------------------------------------------

ABORT_MISSING = 2
OUTCOME = re.compile(r"^report \d+ context 1 tag (\d+) took the (\w+) outcome$", re.MULTILINE)


def scenario_abort(sc, busy, hit, at=None, offset=None, mode="exact"):
    """CMD.ABORT of context 1 with its access phase offset cycles after the decider's first beat.

    hit aborts the tag of the oldest descriptor, otherwise the decider's tag
    is named. In mode either the oldest report may have started before the
    abort, and in mode started it has. Without at no abort is made.
    """
    tags = sn.Tags(0x50)
    cast = setup(sc, busy, tags, ABORT_MISSING)
    decider = cast.decider
    oldest = cast.older[0]
    tag = oldest.desc.tag if hit else decider.desc.tag
    cc.lock(sc)
    release(sc, cast.key, at)
    if at is None:
        cs.send(sc, decider)
    else:
        if offset > 0:
            cs.send(sc, decider)
        processed = None
        if mode == "either":
            processed = lm.report_records(oldest.entry.result, oldest.desc.tag, oldest.entry.seq)
        elif mode == "started":
            sc.block.mark_started(1, 1)
        cc.timed_write(sc, at.beat + offset - 1, cc.cmd_address(1), st.CMD_ABORT | (tag << 8))
        target = sc.block.abort(tag, 1, ordered=True)
        assert target is (oldest.entry if hit and mode != "started" else None)
        if processed is not None:
            sc.alternatives[id(oldest.entry)] = processed
        if offset <= 0:
            cs.send(sc, decider)
    cs.send(sc, cast.behind)
    hold_end(sc, at)
    cs.source_reached(sc)

    # ABORT_MISS, judged by the caller
    cc.lock(sc)
    cc.timed_read(sc, "+0", lm.page_address(1, st.REG_IRQ_STATUS))
    cc.free(sc)
    sc.use(1)
    sc.write(st.REG_IRQ_STATUS, 0xFF)
    cs.wait_all(sc, 0, 1)
    sc.use(0)
    cs.service_orders(sc)
    return 0


def abort_miss(output):
    reads = [value for _, addr, value, _ in cc.timed(output, "R")
             if addr == lm.page_address(1, st.REG_IRQ_STATUS)]
    if len(reads) != 1:
        raise Failure(f"{len(reads)} IRQ_STATUS reads of context 1, one expected")
    return bool(reads[0] & st.IRQ_ABORT_MISS)


def abort_expected(busy, hit, offset, access, started):
    """Outcome of the abort by sections 5.2 and 5.6.

    Until its report starts, the oldest descriptor is the target, waiting or
    completed as MISSING_DATA. Its report has surely not started while the
    deciding beat is not judged, and surely has once it was addressed before
    the access phase.
    """
    if not hit:
        return "missed"
    if busy or offset <= 0:
        return "aborted"
    return "missed" if access > started else "either"


def test_abort(runner, busy, hit):
    out = runner.run("find", scenario_abort, busy, hit, plusargs=["+trace_beats"])
    at = find_timing(out)
    beat = at.beat
    aws, _ = ring_cycles(out, 1, beat)
    if not aws:
        raise Failure("no report of context 1 after the first beat")
    started = aws[0]
    print(f"first beat of context 1 in cycle {beat}, oldest report addressed in cycle {started}")
    if busy:
        check_held(out, at)
        offsets = list(DENSE) + list(SPARSE)
    else:
        offsets = list(range(DENSE.start, started - beat + 4))

    bad = []
    outcomes = []
    for offset in offsets:
        label = f"abort{offset:+d}"
        access = beat + offset
        expected = abort_expected(busy, hit, offset, access, started)
        mode = "started" if hit and expected == "missed" else \
            "either" if expected == "either" else "exact"
        try:
            out = runner.run(label, scenario_abort, busy, hit, at, offset, mode,
                             plusargs=["+trace_beats"])
        except Failure as failure:
            bad.append(f"abort access phase {offset:+d} from the first beat, expected "
                       f"{expected}: {failure}")
            continue
        check_alignment(out, label, at, access)
        miss = abort_miss(out)
        taken = OUTCOME.findall(out)
        if expected == "either":
            if len(taken) != 1:
                raise Failure(f"run {label}: {len(taken)} outcome lines, one expected")
            seen = "aborted" if taken[0][1] == "first" else "missed"
        else:
            seen = expected
        print(f"abort {offset:+d} from the first beat: oldest report {seen}, "
              f"ABORT_MISS {int(miss)}, expected {expected}")
        if miss != (seen == "missed"):
            bad.append(f"abort {offset:+d} from the first beat: the oldest report is {seen} "
                       f"with ABORT_MISS {int(miss)}")
        outcomes.append((offset, seen))
    missed = [offset for offset, seen in outcomes if seen == "missed"]
    if hit and missed and any(seen == "aborted" and offset > missed[0]
                              for offset, seen in outcomes):
        bad.append(f"the abort hits again after it missed: {outcomes}")
    print(f"{len(offsets)} abort offsets from {offsets[0]} to {offsets[-1]}, {len(bad)} failed")
    if bad:
        raise Failure("; ".join(bad))


TESTS = {
    "reset_missing": lambda runner: test_reset(runner, False),
    "reset_missing_busy": lambda runner: test_reset(runner, True),
    "abort_missing": lambda runner: test_abort(runner, False, True),
    "abort_missing_busy": lambda runner: test_abort(runner, True, True),
    "abort_younger_busy": lambda runner: test_abort(runner, True, False),
}


def main():
    args = cc.case_parser(TESTS).parse_args()
    runner = cc.case_runner(args, "top_")
    return cc.run_test(runner, lambda: TESTS[args.test](runner))


if __name__ == "__main__":
    sys.exit(main())