# ============================================================================
# beam_order_cases.py : processing order of beam-mode outcomes
# ============================================================================
"""Top-level runs that place an abort of a waiting descriptor of context 1
on exact cycles around the beat that decides the outcome of a beam-mode
packet of context 3. A first run finds the deciding beat of every round at
the ports, and the second run moves only the abort. The reports come from
the bit-accurate model, and the order of the two reports of every round is
judged against section 5.1 of the specification."""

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

# Cycles from the deciding beat by which a beam-mode outcome has entered
# the processing order (section 5.1)
ENTER_BOUND = 18

# A CMD.ABORT releases its lock in the third cycle after its setup phase
# (section 4.3), so it is decided by then.
ABORT_DECIDED = 3

BEAM_CTX = 3
WAIT_CTX = 1
NEXT_CTX = 0

# (ports, beams, symbols, LRA) with "full" for the build's stream count
SHAPES = ((16, "full", 1, 0), (2, 1, 1, 0), (8, 2, 3, 0), (8, 2, 1, 1), (64, "full", 1, 0))

# Source gaps before the last beats: none, or a drain of the beam pipeline
# and then a gap that leaves the beam datapath one beat per three cycles
# with every register in front of it full up to the deciding beat
PATTERNS = {"line": {}, "backlog": {10: 6, 9: 2}}

# a packet that passes, one dropped at its TLAST inside the last row, and
# one cut by the first beat of a packet of context 0
ENDS = ("pass", "drop", "cut")

# Abort setup phases around the deciding beat in the sweeps of a passing
# packet, the second with its longest drain
SWEEP = range(6, ENTER_BOUND + 1)
SWEEPS = (((8, 2, 3, 0), "line"), ((16, "full", 1, 0), "backlog"))

# Cycles from the release of the held source to the open-packet aborts
OPEN_ABORTS = ((0, 2), (6, 8))


def plan(streams):
    """Rounds as (shape, pattern, end, abort offset from the deciding beat)."""
    rounds = []
    for ports, beams, symbols, lra in SHAPES:
        shape = (ports, streams if beams == "full" else beams, symbols, lra)
        for pattern in PATTERNS:
            for offset in (-ABORT_DECIDED - 1, ENTER_BOUND):
                rounds.append((shape, pattern, "pass", offset))
    for shape in ((16, streams, 1, 0), (2, 1, 1, 0)):
        for end in ENDS[1:]:
            for offset in (-ABORT_DECIDED - 1, ENTER_BOUND):
                rounds.append((shape, "backlog", end, offset))
    for (ports, beams, symbols, lra), pattern in SWEEPS:
        shape = (ports, streams if beams == "full" else beams, symbols, lra)
        for offset in SWEEP:
            rounds.append((shape, pattern, "pass", offset))
    return rounds


def send_tail_gaps(sc, beats, gaps):
    """Beats with TVALID low for gaps[k] cycles before the k-th beat from the end."""
    pr.send_gaps(sc, beats, {len(beats) - k: gap for k, gap in gaps.items()})


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------


def setup(sc):
    cs.ctx_setup(sc, contexts=(NEXT_CTX, WAIT_CTX, BEAM_CTX))
    sc.use(BEAM_CTX)
    probe = bm.beam_desc(sc.num_streams, 0, lm.MAX_PORTS, sc.num_streams, 0, **sn.BEAM_SPEC)
    sn.beam_write_set(sc, 0, sn.beam_weights_for(sc, probe), lm.MAX_PORTS)
    return sn.Tags(0x10)


def waiting(sc, tags):
    sc.use(WAIT_CTX)
    desc = sn.small_desc(sc, tags.next())
    return sc.push("waiting", desc, sn.random_signal(sc.rng, desc, 10.0, ues=1), expect_reason=0)


def abort_write(sc, cycle, ctx, tag):
    cc.timed_write(sc, cycle, lm.page_address(ctx, st.REG_CMD), st.CMD_ABORT | (tag << 8))


def scenario_rounds(sc, rounds, setups):
    """Every round: the beam packet held, released by the host, and the abort.

    setups gives the abort setup phase of each round from the release, or
    None for the finding run, which aborts long after the packet.
    """
    tags = setup(sc)
    for index, (shape, pattern, end, _) in enumerate(rounds):
        ports, beams, symbols, lra = shape
        sc.comment(f"round {index}: {ports} ports, {beams} beams, {symbols} symbols, "
                   f"LRA {lm.LRA_LENGTH[lra]}, {pattern}, {end}")
        sc.use(BEAM_CTX)
        desc = bm.beam_desc(sc.num_streams, tags.next(), ports, beams, 0,
                            **dict(sn.BEAM_SPEC, symbols=symbols, lra=lra, timeout=0))
        occ = sn.beam_push(sc, "beam", desc, rows=bm.make_port_rows(sc.rng, desc))
        nxt = None
        if end == "cut":
            sc.use(NEXT_CTX)
            nxt = sc.push("next", sn.small_desc(sc, tags.next()), expect_reason=0)
        wait = waiting(sc, tags)

        beats = sc.beats_of(occ, "natural")
        if end == "drop":
            beats = beats[:-desc.row_beats // 2]
            beats[-1][2] = 1
        elif end == "cut":
            beats = beats[:-desc.row_beats // 2]
            beats[-1][2] = 0
        key = sc.keys
        sc.keys += 1
        sc.source.append(f"H {key}")

        cc.lock(sc)
        sc.host.append(f"TSIG +0 {key}")
        # the finding run aborts past the accepted time of section 2.4
        rows = len(beats) // desc.row_beats + 1
        setup_at = setups[index] if setups is not None else 2 * len(beats) + 6 * rows + 250
        abort_write(sc, f"+{setup_at}", WAIT_CTX, wait.desc.tag)
        cc.free(sc)
        send_tail_gaps(sc, beats, PATTERNS[pattern])
        if nxt is not None:
            sc.send(sc.beats_of(nxt), gap_max=0)
        sc.block.abort(wait.desc.tag, WAIT_CTX)
        cs.source_reached(sc)
        cs.wait_all(sc, NEXT_CTX, WAIT_CTX, BEAM_CTX)

    # aborts of an open beam packet, then of the waiting descriptor
    for first, second in OPEN_ABORTS:
        sc.comment(f"abort of the open packet {first} cycles after its release")
        sc.use(BEAM_CTX)
        desc = bm.beam_desc(sc.num_streams, tags.next(), 16, 2, 0, **dict(sn.BEAM_SPEC, timeout=0))
        occ = sn.beam_push(sc, "open", desc, rows=bm.make_port_rows(sc.rng, desc))
        wait = waiting(sc, tags)
        beats = sc.beats_of(occ, "natural")
        cut = 3 * desc.row_beats // 2
        sc.send(beats[:cut], gap_max=0)
        cs.source_reached(sc)
        key = sc.keys
        sc.keys += 1
        sc.source.append(f"H {key}")
        cc.lock(sc)
        sc.host.append(f"TSIG +0 {key}")
        abort_write(sc, f"+{first}", BEAM_CTX, desc.tag)
        abort_write(sc, f"+{second}", WAIT_CTX, wait.desc.tag)
        cc.free(sc)
        # the beats the source sends before the abort are all in mid-row
        sc.block.abort(desc.tag, BEAM_CTX)
        sc.block.abort(wait.desc.tag, WAIT_CTX)
        sc.send(beats[cut:], gap_max=0)
        cs.source_reached(sc)
        cs.wait_all(sc, WAIT_CTX, BEAM_CTX)
    sc.use(0)
    return 0


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------


def round_views(output, count):
    """Per round: release cycle, deciding beat and the first AW of rings 1 and 3."""
    locks = [int(m[1]) for m in re.finditer(r"^TIMED LOCK (\d+)$", output, re.MULTILINE)]
    if len(locks) != count:
        raise Failure(f"{len(locks)} bus holds for {count} rounds")
    writes = [w for w in cc.timed(output, "W")
              if (w[2] & st.CMD_ABORT) and (w[1] >> 12) == WAIT_CTX + 1]
    beam = [p for p in pr.packets(output) if p[0] == BEAM_CTX]
    after = [p for p in pr.packets(output) if p[0] == NEXT_CTX]
    bursts = pr.bursts(output)
    views = []
    for index, base in enumerate(locks):
        end = locks[index + 1] if index + 1 < len(locks) else 1 << 62
        # the open-packet rounds start their packet before the hold
        packets = [p for p in beam if base < p[2][0] < end]
        deciding = packets[0][2][-1] if packets else None
        cut = [p for p in after if base < p[2][0] < end]
        if cut:
            deciding = cut[0][2][0]
        first = {}
        for ctx in (WAIT_CTX, BEAM_CTX):
            found = [b["aw"] for b in bursts
                     if pr.ring_of(b["addr"]) == ctx and base < b["aw"] < end]
            if not found:
                raise Failure(f"round {index}: no report of context {ctx}")
            first[ctx] = found[0]
        abort = [w[0] for w in writes if base <= w[0] < end]
        views.append(dict(base=base, deciding=deciding, abort=abort[0] if abort else None,
                          first=first))
    return views


def order_name(view):
    return "abort first" if view["first"][WAIT_CTX] < view["first"][BEAM_CTX] else "beam first"


def test_order(runner):
    rounds = plan(runner.streams)
    count = len(rounds) + len(OPEN_ABORTS)
    found = round_views(runner.run("find", scenario_rounds, rounds, None,
                                   plusargs=["+trace_beats"]), count)
    setups = [found[i]["deciding"] - found[i]["base"] + offset
              for i, (_, _, _, offset) in enumerate(rounds)]
    views = round_views(runner.run("sweep", scenario_rounds, rounds, setups,
                                   plusargs=["+trace_beats"]), count)

    bad = []
    switch = {}
    for index, ((shape, pattern, end, offset), view) in enumerate(zip(rounds, views)):
        ports, beams, symbols, lra = shape
        where = (f"round {index} ({ports} ports, {beams} beams, {symbols} symbols, "
                 f"LRA {lm.LRA_LENGTH[lra]}, {pattern}, {end})")
        deciding = view["deciding"] - view["base"]
        if deciding != found[index]["deciding"] - found[index]["base"]:
            raise Failure(f"{where}: deciding beat moved between the runs")
        placed = view["abort"] - view["deciding"]
        if placed != offset:
            raise Failure(f"{where}: abort set up {placed} cycles from the deciding beat, "
                          f"wanted {offset}")
        seen = order_name(view)
        print(f"{where}: abort set up {placed:+d} cycles from the deciding beat, {seen}")
        if offset <= -ABORT_DECIDED - 1:
            want = "abort first"
        elif offset >= ENTER_BOUND:
            want = "beam first"
        else:
            switch.setdefault((shape, pattern), []).append((offset, seen))
            continue
        if seen != want:
            bad.append(f"{where}: abort set up {placed:+d} cycles from the deciding beat, "
                       f"{seen}, expected {want}")
    for ((ports, beams, symbols, _), pattern), seen in switch.items():
        later = [offset for offset, order in seen if order == "beam first"]
        if later:
            print(f"sweep of {ports} ports, {beams} beams, {symbols} symbols, {pattern}: the "
                  f"beam outcome goes first from an abort set up {min(later)} cycles after its "
                  "TLAST beat")

    for (first, second), view in zip(OPEN_ABORTS, views[len(rounds):]):
        seen = order_name(view)
        print(f"abort of the open packet {first} cycles after the release, of the waiting "
              f"descriptor {second}: {seen}")
        if seen != "beam first":
            bad.append(f"abort of the open packet {first} cycles after the release: the abort "
                       f"of the waiting descriptor set up {second - first} cycles later goes "
                       "first")
    if bad:
        raise Failure("; ".join(bad))


def main():
    parser = cc.case_parser(dict(order=test_order))
    args = parser.parse_args()
    runner = cc.case_runner(args, "top_beam_enter_")
    return cc.run_test(runner, lambda: test_order(runner))


if __name__ == "__main__":
    sys.exit(main())
