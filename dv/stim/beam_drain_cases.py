# ============================================================================
# beam_drain_cases.py : context reset during a beam-mode drain
# ============================================================================
"""Top-level runs in which a beam-mode packet of context 1 is dropped inside a
row, a beat of context 2 is discarded while the beam datapath drains, and
context 1 is reset on every cycle of the drain. The testbench judges every
report, count and register read against the bit-accurate model, and the
timed reads of RESETTING, GATED[11] and WSTATUS are judged here."""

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
from dv.stim import scenarios as sn  # noqa: E402

Failure = cc.Failure

# ----------------------------------------------------------------------------
# Contexts, shapes and timing
# ----------------------------------------------------------------------------

BUSY = 0
DRAINED = 1
DISCARDING = 2
DRAINED_SET = DRAINED & 1
OTHER_SET = DISCARDING & 1

PORTS = 16
DROP_SYMBOLS = 2
# The packet is cut at this beat of this port row of symbol 0, so the beats
# in the beam pipeline update the first words of the rows of symbol 0, which
# the packet queued behind writes first.
CUT_ROW = 2
CUT_BEAT = 3
# tag of the discarded beat, never waiting in context 2
STRAY_TAG = 0xEE

# Reset gaps, access phase less the cycle after the deciding beat was
# accepted. The lock of a dropped occasion is released by the eighteenth
# cycle and the drain lasts at most 64.
GAPS = tuple(range(1, 15)) + (18, 64)

# probe reads between the first weight writes after RESETTING falls
PROBES_AFTER = 6
# A GATED[11] read pair set up this many cycles or more after the first read
# of RESETTING low must show the beam datapath gated. The count is taken to
# follow the clock enable by at most two cycles, so a pair from here counts
# no cycle before that first read.
GATED_SLACK = 2
LOCK_RELEASE_FIRST = 5
LOCK_RELEASE_LAST = 18

MAX_CYCLES = 1_000_000

STATUS_ADDR = lm.page_address(DRAINED, st.REG_STATUS)
WSTATUS_ADDR = lm.page_address(DRAINED, st.REG_WSTATUS)
GATED_BEAM = lm.page_address(None, st.GLOBAL_GATED + 4 * 11)


class Runner(cc.Runner):
    """Runner of ctx_collisions with a watchdog of its own."""

    def run(self, label, scenario, *args, plusargs=()):
        return super().run(label, scenario, *args,
                           plusargs=[f"+max_cycles={MAX_CYCLES}", "+trace_beats"]
                           + list(plusargs))


# ----------------------------------------------------------------------------
# Descriptors and beats
# ----------------------------------------------------------------------------


def busy_desc(sc, tag):
    return sn.build_desc(sc, dict(streams=min(4, sc.num_streams), symbols=2, roots=[3, 4],
                                  ncs=13, shifts=8), tag)


def direct_desc(sc, tag):
    return sn.build_desc(sc, dict(streams=min(2, sc.num_streams), symbols=1, roots=[11], ncs=17,
                                  shifts=8), tag)


def beam_desc(sc, tag, wset, symbols=1):
    return bm.beam_desc(sc.num_streams, tag, PORTS, sc.num_streams, wset, symbols=symbols,
                        roots=[25], ncs=13, shifts=8, preambles=8)


def weights(sc, azimuth):
    return bm.sector_weights(bm.planar_array(PORTS), sc.num_streams, azimuth, 0.0)


def push_direct(sc, name, tag):
    desc = direct_desc(sc, tag)
    return sc.push(name, desc, sn.random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)


def push_beam(sc, name, tag, wset, symbols=1):
    desc = beam_desc(sc, tag, wset, symbols)
    return sn.beam_push(sc, name, desc, sn.beam_signal(sc, desc))


def out_of_range(beat, ports):
    """Copy of a port beat moved to the first port above the occasion's ports."""
    data, tuser, _ = beat
    tuser &= ~(0xF | (0x3 << 20))
    tuser |= (ports & 0xF) | ((ports >> 4) << 20)
    return [data, tuser, 0]


def stray_beat(sc):
    data = int.from_bytes(sc.rng.bytes(16), "little")
    return [data, sc.tuser(0, 0, STRAY_TAG, 3, ctx=DISCARDING), 1]


def beats_sent(sc):
    return sum(1 for line in sc.source if line.startswith("B "))


# ----------------------------------------------------------------------------
# Timed transfers
# ----------------------------------------------------------------------------


def timed_weight(sc, at, addr, data):
    """Weight register write at a fixed cycle with the PSLVERR the model gives."""
    error = sc.block.weight_write(addr, data, 0xF, DRAINED)
    cc.timed_write(sc, f"+{at}", lm.page_address(DRAINED, addr), data, int(error))


def timed_rewrite(sc, matrix, at=0, lead=0, probe=GATED_BEAM):
    """Set DRAINED_SET of context 1 written from cycle +at after RESETTING reads low.

    lead GATED[11] reads go first. WADDR points at the last beam of the last
    port, so the first write stores that port at once with every other beam
    zero. The other ports follow, with the probe register read between the
    first writes.
    """
    for _ in range(lead):
        cc.timed_read(sc, f"+{at}", GATED_BEAM)
        at += 2
    beams = sc.num_streams
    writes = [(st.REG_WDATA, lm.weight_word(matrix[beams - 1][PORTS - 1]))]
    writes.append((st.REG_WADDR, DRAINED_SET << 10))
    for port in range(PORTS - 1):
        for beam in range(beams):
            writes.append((st.REG_WDATA, lm.weight_word(matrix[beam][port])))
    writes.append((st.REG_WCMD, 1 << DRAINED_SET))
    for index, (addr, data) in enumerate(writes):
        timed_weight(sc, at, addr, data)
        at += 2
        if index < PROBES_AFTER:
            cc.timed_read(sc, f"+{at}", probe)
            at += 2


def read_back(sc, wset, port):
    sc.weight_write(st.REG_WADDR, (wset << 10) | (port << 4))
    for _ in range(sc.num_streams):
        sc.weight_read(st.REG_WDATA)


def hold_source(sc):
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    return key


def timed_push(sc, desc, at, release=None):
    """CMD.PUSH of context 1 staged before its reset, at a fixed cycle after RESETTING falls.

    The source key release lets the packet go so that its first beat is
    accepted two cycles after the access phase of the push at the earliest.
    """
    cc.timed_write(sc, f"+{at}", lm.page_address(DRAINED, st.REG_CMD), st.CMD_PUSH)
    sc.block.context_reset_done(DRAINED)
    reason, entry = sc.block.push(desc, sc.roots_written[DRAINED], None, DRAINED)
    assert reason == 0, reason
    if release is not None:
        sc.host.append(f"TSIG +{at + 3} {release}")
    cc.timed_read(sc, f"+{at + 4}", lm.page_address(DRAINED, st.REG_PUSH_RESULT),
                  cc.result_word(0, desc.tag), 0xFFFF)
    sc.block.push_result_seen(DRAINED)
    sc.roots_written[DRAINED] = [False] * 64
    rows = bm.make_port_rows(sc.rng, desc, sn.beam_signal(sc, desc))
    return st.Occasion("follow", desc, rows, entry)


# ----------------------------------------------------------------------------
# Scenario
# ----------------------------------------------------------------------------


def setup(sc, full=False):
    """Rings and weight sets, and with full the entries that context 3 holds."""
    cs.ctx_setup(sc, contexts=(BUSY, DRAINED, DISCARDING),
                 quotas=FULL_QUOTAS if full else None)
    if full:
        sc.use(IDLE)
        sc.write(st.REG_CTRL, 1)
        idle = sn.Tags(0xF0)
        for _ in range(FULL_QUOTAS[IDLE]):
            sc.push("idle", direct_desc(sc, idle.next()), expect_reason=0)
    sc.use(DRAINED)
    sn.beam_write_set(sc, DRAINED_SET, weights(sc, 0.0), PORTS)
    sn.beam_write_set(sc, 1 - DRAINED_SET, weights(sc, 20.0), PORTS)
    sc.use(DISCARDING)
    sn.beam_write_set(sc, OTHER_SET, weights(sc, -12.0), PORTS)


def probe_plan(gap):
    """Timed reads ahead of the reset, GATED[11] and WSTATUS by turns."""
    start = gap - 2 * ((gap - 1) // 2)
    return [(at, WSTATUS_ADDR if index % 2 else GATED_BEAM)
            for index, at in enumerate(range(start, gap - 1, 2))]


# Pieces of every mode: a busy occasion of context 0 that holds the other
# half, the packet sent behind the stray beat, and a push of context 1 in the
# first cycle after RESETTING reads low, naming the other weight set or the
# same, with its beam-mode packet at once or an abort before it. With full
# set, context 3 holds 12 entries that never get data and context 2 three
# that wait through the drop, so the push of context 1 after its reset can
# only take the entry of the dropped occasion.
MODES = {
    "half":        dict(busy=True,  behind="direct", follow=None,    full=False, abort=False),
    "beam":        dict(busy=False, behind="beam",   follow=None,    full=False, abort=False),
    "follow":      dict(busy=False, behind=None,     follow="other", full=False, abort=False),
    "busy_follow": dict(busy=True,  behind=None,     follow="other", full=False, abort=False),
    "full_same":   dict(busy=False, behind=None,     follow="same",  full=True,  abort=False),
    "full_abort":  dict(busy=False, behind=None,     follow="same",  full=True,  abort=True),
}
# cycles after the push of context 1 at which it is aborted before its packet
ABORT_AT = 8
# A WDATA write to the set of the push after the reset, which its lock must refuse
SAME_WRITE_AT = 24
IDLE = 3
FULL_QUOTAS = [0, 1, 3, 12]


def episode(sc, tags, mode, kind, discard, b_gap, gap, number):
    """One drop, discard and reset of context 1, then new work of contexts 1 and 2."""
    pieces = MODES[mode]
    sc.comment(f"episode {number}: {mode}, {kind}, beat of context 2 {discard} after "
               f"{b_gap}, reset {gap}")
    for ctx in (BUSY, DRAINED, DISCARDING):
        sc.use(ctx)
        sc.write(st.REG_IRQ_STATUS, 0xFF)
    reporting = {DRAINED, DISCARDING}
    ended = []

    # occasions ahead of the drop
    if pieces["busy"]:
        sc.use(BUSY)
        busy = sc.push("busy", busy_desc(sc, tags.next()), expect_reason=0)
        ended.append(busy)
        reporting.add(BUSY)
    if pieces["behind"] == "direct":
        behind = push_direct(sc, "behind", tags.next())
    elif pieces["behind"] == "beam":
        sc.use(DISCARDING)
        behind = push_beam(sc, "behind", tags.next(), OTHER_SET)
    if pieces["behind"]:
        ended.append(behind)
    if pieces["full"]:
        sc.use(DISCARDING)
        waiting = [push_beam(sc, "other_beam", tags.next(), OTHER_SET),
                   push_direct(sc, "other_direct", tags.next()),
                   push_direct(sc, "other_direct", tags.next())]
        sc.read_global(st.GLOBAL_STATUS, 15 << 4, cc.STATUS_QUEUE_COUNT)
    sc.use(DRAINED)
    dropped = push_beam(sc, "dropped", tags.next(), DRAINED_SET, DROP_SYMBOLS)
    sc.weight_write(st.REG_WADDR, (DRAINED_SET << 10) | ((PORTS - 1) << 4)
                    | (sc.num_streams - 1))
    if pieces["follow"]:
        follow_set = DRAINED_SET if pieces["follow"] == "same" else 1 - DRAINED_SET
        follow_desc = beam_desc(sc, tags.next(), follow_set)
        sc.write_descriptor(follow_desc, write_roots=False)
    if discard == "disabled":
        sc.use(DISCARDING)
        sc.write_ring(st.REG_CTRL, 2)

    # source: the busy occasion, then the cut packet, the stray beat and what follows
    if pieces["busy"]:
        cs.send(sc, busy)
        sent = sc.keys
        sc.keys += 1
        sc.source_mark(sent)
    hold = hold_source(sc)
    beats = sc.beats_of(dropped)
    cut = CUT_ROW * dropped.desc.row_beats + CUT_BEAT
    sc.send(beats[:cut], gap_max=0)
    if kind == "row_range":
        sc.send([out_of_range(beats[cut], dropped.desc.ports)], gap_max=0)
        deciding = beats_sent(sc)
    if b_gap:
        sc.source_gap(b_gap)
    if discard != "none":
        sc.send([stray_beat(sc)], gap_max=0)
    if kind == "truncated":
        deciding = beats_sent(sc)
    if pieces["behind"]:
        cs.send(sc, behind)
    if pieces["follow"]:
        follow_hold = hold_source(sc)
    assert dropped.entry.result.status == (lm.STATUS_ROW_RANGE if kind == "row_range"
                                           else lm.STATUS_TRUNCATED)

    # host: the reset timed from the deciding beat, the set rewritten at once
    if pieces["busy"]:
        sc.wait_source(sent)
    cc.arm_reset(sc, DRAINED)
    cc.lock(sc)
    sc.host.append(f"TSIG +2 {hold}")
    sc.host.append(f"TBEAT {deciding}")
    for at, addr in probe_plan(gap):
        cc.timed_read(sc, f"+{at}", addr)
    cc.timed_reset(sc, DRAINED, f"+{gap}")
    if pieces["follow"]:
        for index, u in enumerate(follow_desc.roots):
            cc.timed_write(sc, f"+{gap + 2 + 2 * index}",
                           lm.page_address(DRAINED, st.REG_ROOT + 4 * index), u)
            sc.roots_written[DRAINED][index] = True
    sc.host.append(f"TPOLL {STATUS_ADDR:04x} 00000000 {st.STATUS_RESETTING:08x}")
    at = 0
    if pieces["abort"]:
        # aborted while it waits, so its packet comes later and is discarded
        follow = timed_push(sc, follow_desc, 0)
        cc.timed_write(sc, f"+{ABORT_AT}", lm.page_address(DRAINED, st.REG_CMD),
                       st.CMD_ABORT | (follow_desc.tag << 8))
        assert sc.block.abort(follow_desc.tag, DRAINED, ordered=True) is follow.entry
        sc.host.append(f"TSIG +{ABORT_AT + 8} {follow_hold}")
        sc.use(DRAINED)
        cs.send(sc, follow)
        at = ABORT_AT + 2
    elif pieces["follow"]:
        follow = timed_push(sc, follow_desc, 0, follow_hold)
        ended.append(follow)
        sc.use(DRAINED)
        cs.send(sc, follow)
        at = 6
    matrix = weights(sc, 7.0 * (number % 5) - 14.0)
    if pieces["follow"] == "same":
        # the set is locked again by the push, so it is rewritten after its report
        for step in range(at + 2, at + SAME_WRITE_AT, 4):
            cc.timed_read(sc, f"+{step}", WSTATUS_ADDR)
        timed_weight(sc, at + SAME_WRITE_AT, st.REG_WDATA, 0x7FFF_8001)
        for step in range(at + SAME_WRITE_AT + 4, at + SAME_WRITE_AT + 40, 4):
            cc.timed_read(sc, f"+{step}", WSTATUS_ADDR)
    else:
        timed_rewrite(sc, matrix, at, 2 if pieces["busy"] and not pieces["follow"] else 0,
                      WSTATUS_ADDR if pieces["follow"] else GATED_BEAM)
    cc.free(sc)
    if pieces["follow"]:
        # pushed already, so the testbench does not read the reset state again
        sc.deferred_resets.discard(DRAINED)
        sc.host.append(f"CTXWAIT {DRAINED} POLLED")
        sc.block.context_reset_done(DRAINED)
    else:
        sc.context_reset_done(DRAINED)

    if pieces["follow"] == "same":
        cs.ring_again(sc, DRAINED)
        cs.wait_all(sc, DRAINED)
        sc.weight_read(st.REG_WSTATUS)
        sc.weight_write(st.REG_WADDR, (DRAINED_SET << 10) | ((PORTS - 1) << 4)
                        | (sc.num_streams - 1))
        sc.weight_write(st.REG_WDATA, lm.weight_word(matrix[sc.num_streams - 1][PORTS - 1]))
        sc.weight_write(st.REG_WADDR, DRAINED_SET << 10)
        for port in range(PORTS - 1):
            for beam in range(sc.num_streams):
                sc.weight_write(st.REG_WDATA, lm.weight_word(matrix[beam][port]))
        sc.weight_write(st.REG_WCMD, 1 << DRAINED_SET)

    # counts and interrupt bits of both contexts, reports left out
    later = st.IRQ_REPORT | st.IRQ_OCC_ERROR
    sc.use(DRAINED)
    discards = sc.block.contexts[DRAINED].discards
    sc.read(st.REG_DISCARDS, discards)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_DISCARD if discards else 0, 0xFF & ~later)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_DISCARD)
    sc.weight_read(st.REG_WSTATUS)
    read_back(sc, DRAINED_SET, PORTS - 1)
    sc.use(DISCARDING)
    sc.read(st.REG_DISCARDS, sc.block.contexts[DISCARDING].discards)
    sc.read(st.REG_IRQ_STATUS, 0 if discard == "none" else st.IRQ_DISCARD, 0xFF & ~later)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_DISCARD)
    if discard == "disabled":
        sc.write_ring(st.REG_CTRL, 3)

    # new beam-mode and direct-mode work of both contexts
    if pieces["follow"] != "same":
        cs.ring_again(sc, DRAINED)
    sc.use(DRAINED)
    if pieces["full"]:
        # one entry for context 1, so its occasions take turns
        sc.sync()
        for occ in waiting:
            cs.send(sc, occ)
        cs.wait_all(sc, DRAINED)
        fresh = [push_beam(sc, "fresh_beam", tags.next(), DRAINED_SET)]
        cs.send(sc, fresh[0])
        cs.wait_all(sc, DRAINED)
        fresh.append(push_direct(sc, "fresh_direct", tags.next()))
        cs.send(sc, fresh[1])
        fresh += waiting
    else:
        fresh = [push_beam(sc, "fresh_beam", tags.next(), DRAINED_SET),
                 push_direct(sc, "fresh_direct", tags.next())]
        sc.weight_read(st.REG_WSTATUS)
        sc.use(DISCARDING)
        fresh += [push_direct(sc, "other_direct", tags.next()),
                  push_beam(sc, "other_beam", tags.next(), OTHER_SET)]
        for occ in (fresh[0], fresh[2], fresh[3], fresh[1]):
            cs.send(sc, occ)
    cs.wait_all(sc, BUSY, DRAINED, DISCARDING)
    for occ in ended + fresh:
        assert occ.entry.result.status == lm.STATUS_OK, (occ.name, occ.entry.result.status)

    for ctx in (BUSY, DRAINED, DISCARDING):
        sc.use(ctx)
        errors = ctx == DRAINED and pieces["abort"]
        sc.read(st.REG_IRQ_STATUS, (st.IRQ_REPORT if ctx in reporting else 0)
                | (st.IRQ_OCC_ERROR if errors else 0))
        sc.read(st.REG_DISCARDS, sc.block.contexts[ctx].discards)
    sc.use(DRAINED)
    sc.weight_read(st.REG_WSTATUS)


def scenario_sweep(sc, mode, kind, discard, b_gaps, gaps):
    full = MODES[mode]["full"]
    setup(sc, full)
    tags = sn.Tags(0x10)
    for number, gap in enumerate(gaps):
        b_gap = b_gaps[number % len(b_gaps)]
        episode(sc, tags, mode, kind, discard, b_gap, gap, number)
    if full:
        sc.context_reset(IDLE)
        sc.context_reset_done(IDLE)
    sc.use(BUSY)
    return 0


# ----------------------------------------------------------------------------
# Judgement of the timed reads
# ----------------------------------------------------------------------------


def timed_lines(output):
    """Timed transfers grouped by episode, each opened by its TIMED LOCK line."""
    episodes = []
    for line in output.splitlines():
        if line.startswith("TIMED LOCK"):
            episodes.append(dict(reads=[], writes=[], beat=None, poll=None))
        elif not episodes:
            continue
        elif m := re.match(r"^TIMED R (\d+) ([0-9a-f]+) ([0-9a-f]+) \d$", line):
            episodes[-1]["reads"].append((int(m[1]), int(m[2], 16), int(m[3], 16)))
        elif m := re.match(r"^TIMED W (\d+) ([0-9a-f]+) ([0-9a-f]+) (\d)$", line):
            episodes[-1]["writes"].append((int(m[1]), int(m[2], 16), int(m[3], 16), int(m[4])))
        elif m := re.match(r"^TIMED BEAT \d+ (\d+)$", line):
            episodes[-1]["beat"] = int(m[1])
        elif m := re.match(r"^TIMED POLL (\d+)$", line):
            episodes[-1]["poll"] = int(m[1])
    return episodes


def beat_cycles(output):
    """Accepted beats as (cycle, context, tag)."""
    return [(int(m[1]), int(m[2]), int(m[3])) for m in re.finditer(
        r"^beat (\d+) context (\d) stream \d+ symbol \d+ tag (\d+) ", output, re.MULTILINE)]


def judge(timed, beats, gap, first_poll, beam_from, follow_set=None):
    """Findings of one episode against sections 4.3, 5.8 and 5.9, and its figures.

    first_poll is the first STATUS read, counted from the access phase.
    GATED[11] is judged only up to the next beat that beam_from(accept)
    names, the first beat of a later beam-mode packet, which enables the
    beam datapath again.
    """
    bad = []
    accept = timed["beat"]
    resets = [w for w in timed["writes"]
              if w[1] == lm.page_address(DRAINED, st.REG_CMD) and w[2] & st.CMD_RESET]
    if accept is None or len(resets) != 1:
        raise Failure("an episode without its deciding beat or its reset write")
    access = resets[0][0] + 1
    if access != accept + 1 + gap:
        raise Failure(f"reset access phase in cycle {access}, wanted {accept + 1 + gap}")
    stray = [c for c, ctx, tag in beats if ctx == DISCARDING and tag == STRAY_TAG
             and accept - 64 < c <= accept + 64]
    if len(stray) > 1:
        raise Failure(f"{len(stray)} stray beats of context 2 near cycle {accept}")

    status = [(c, v) for c, a, v in timed["reads"] if a == STATUS_ADDR]
    gated = [(c, v) for c, a, v in timed["reads"] if a == GATED_BEAM]
    locks = [(c, (v >> (2 + DRAINED_SET)) & 1) for c, a, v in timed["reads"]
             if a == WSTATUS_ADDR]
    if not status or status[0][0] != access + first_poll:
        raise Failure(f"RESETTING not first read {first_poll} cycles after the access phase")
    if first_poll == 1 and status[0][1] & st.STATUS_RESETTING == 0:
        bad.append(f"RESETTING reads 0 in the cycle after the access phase ({access + 1})")
    low = [c for c, v in status if not v & st.STATUS_RESETTING]
    if len(low) != 1 or low[0] != status[-1][0]:
        raise Failure("the poll of RESETTING did not end at its first low read")
    fall = low[0]
    if fall - access > 129:
        bad.append(f"RESETTING first read low {fall - access} cycles after the access phase")

    # beam datapath enabled between two reads when its gated count grew less
    limit = beam_from(accept)
    enabled = [(a, b) for (a, x), (b, y) in zip(gated, gated[1:])
               if ((y - x) & 0xFFFFFFFF) < b - a and b <= limit]
    late = [(a, b) for a, b in enabled if a >= fall + GATED_SLACK]
    if late:
        bad.append("beam datapath enabled between the reads set up "
                   + ", ".join(f"{a - accept} and {b - accept}" for a, b in late)
                   + f" cycles after the deciding beat, RESETTING first read low at "
                   f"{fall - accept}")
    pushes = [w[0] + 1 for w in timed["writes"]
              if w[1] == lm.page_address(DRAINED, st.REG_CMD) and w[2] & st.CMD_PUSH]
    for c, lock in locks:
        if c < accept + LOCK_RELEASE_FIRST and c < access and not lock:
            bad.append(f"LOCK{DRAINED_SET} reads 0 at {c - accept}, before its release")
        relocked = follow_set == DRAINED_SET and pushes and c > pushes[0]
        if (c > accept + LOCK_RELEASE_LAST or c >= fall) and lock and not relocked:
            bad.append(f"LOCK{DRAINED_SET} reads 1 at {c - accept}, after its release")
    aborts = [w[0] for w in timed["writes"]
              if w[1] == lm.page_address(DRAINED, st.REG_CMD) and w[2] & st.CMD_ABORT]
    if pushes:
        # held from the push's access phase, released in the third cycle after an abort's setup
        for c, a, v in timed["reads"]:
            if a != WSTATUS_ADDR or c <= pushes[0]:
                continue
            lock = (v >> (2 + follow_set)) & 1
            if aborts and c >= aborts[0] + 4:
                if lock:
                    bad.append(f"LOCK{follow_set} reads 1 at {c - accept}, after the abort "
                               f"set up at {aborts[0] - accept}")
            elif not lock:
                bad.append(f"LOCK{follow_set} reads 0 at {c - accept}, with the push "
                           f"naming it accepted at {pushes[0] - accept} and not reported")
    return bad, dict(stray=stray[0] - accept if stray else None, fall=fall - accept,
                     access=access - accept)


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------

# Runs of each test: mode, drop kind, discard kind and the source gaps ahead of
# the stray beat, taken by turns. The run without a stray beat is the control
# of the GATED[11] check.
TESTS = {
    "reset": (("half", "row_range", "none", (0,)),
              ("half", "row_range", "no_tag", (0, 4, 5, 6, 7, 8, 10)),
              ("half", "truncated", "disabled", (0, 1, 2, 3)),
              ("beam", "truncated", "no_tag", (0, 1, 2, 3))),
    "follow": (("follow", "row_range", "no_tag", (0, 4, 5, 6, 7, 8, 10)),
               ("busy_follow", "truncated", "no_tag", (0, 1, 2, 3)),
               ("full_same", "row_range", "no_tag", (0, 4, 5, 6, 7, 8, 10)),
               ("full_abort", "truncated", "disabled", (0, 1, 2, 3))),
}


def judge_run(mode, label, out, gaps):
    """Findings of every episode of a run whose timed window was completed."""
    pieces = MODES[mode]
    beats = beat_cycles(out)
    episodes = [e for e in timed_lines(out) if e["poll"] is not None]
    ctx = DRAINED if pieces["follow"] else DISCARDING

    def beam_from(accept):
        later = [c for c, context, tag in beats if c > accept and context == ctx
                 and tag != STRAY_TAG]
        return min(later, default=accept + MAX_CYCLES) + 2

    follow_set = {"same": DRAINED_SET, "other": 1 - DRAINED_SET}.get(pieces["follow"])
    bad = []
    for gap, timed in zip(gaps, episodes):
        found, figures = judge(timed, beats, gap, 3 if pieces["follow"] else 1, beam_from,
                               follow_set)
        stray = figures["stray"]
        print(f"{label} reset {gap}: stray beat "
              f"{'none' if stray is None else f'at {stray:+d}'}, access phase at "
              f"{figures['access']}, RESETTING first read low at {figures['fall']}")
        bad += [f"{label} reset {gap}: {text}" for text in found]
    return bad, len(episodes)


def run_sweeps(runner, runs, gaps=GAPS):
    bad = []
    for mode, kind, discard, b_gaps in runs:
        label = f"{mode}_{kind}_{discard}"
        try:
            out = runner.run(label, scenario_sweep, mode, kind, discard, b_gaps, gaps)
        except Failure as failure:
            bad.append(f"{label}: {failure}")
            log = runner.directory / label / "sim.log"
            if log.exists():
                found, judged = judge_run(mode, label, log.read_text(), gaps)
                bad += found
                print(f"{label}: {judged} of {len(gaps)} episodes ran before the failure")
            continue
        found, judged = judge_run(mode, label, out, gaps)
        if judged != len(gaps):
            raise Failure(f"run {label}: {judged} timed episodes, {len(gaps)} expected")
        bad += found
    if bad:
        raise Failure("; ".join(bad))


def main():
    args = cc.case_parser(TESTS).parse_args()
    runner = cc.case_runner(args, "top_ctx_beam_drain_", (), Runner)
    return cc.run_test(runner, lambda: run_sweeps(runner, TESTS[args.test]))


if __name__ == "__main__":
    sys.exit(main())
