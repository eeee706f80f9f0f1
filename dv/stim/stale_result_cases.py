# ============================================================================
# stale_result_cases.py : context reset with its result held in the ingress
# ============================================================================
"""Top-level runs in which a context reset ends while a result of the context
is still held in the ingress behind a full result FIFO, and the freed entry is
pushed again at once. Every run is judged by the testbench against the
bit-accurate model."""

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

HELD_TAG = 0xD0
LEAD_ROOTS = {16: 64, 4: 16}
# The skipped results fill what lies between the lead occasion and the held
# result: three detector job slots, the job register, four FIFO places and
# the result register of the ingress.
SKIPPED = 9
HELD_WSET = 1
HELD_PORTS = 16
# cycles from the last beat sent to the abort of the held entry, so that the
# packet ahead of it is decided first
SETTLE = 64
MODES = ("abort", "lock")


class Runner(cc.Runner):
    """Runner of ctx_collisions with a watchdog of its own."""

    def run(self, label, scenario, *args, plusargs=()):
        return super().run(label, scenario, *args,
                           plusargs=[f"+max_cycles={MAX_CYCLES}"] + list(plusargs))


# ----------------------------------------------------------------------------
# Scenario
# ----------------------------------------------------------------------------


def lead_desc(sc, tag, roots):
    return sn.build_desc(sc, dict(streams=1, symbols=2, roots=list(range(1, roots + 1)), ncs=13,
                                  shifts=1, preambles=roots), tag)


def held_beam_desc(sc, tag):
    return bm.beam_desc(sc.num_streams, tag, HELD_PORTS, sc.num_streams, HELD_WSET, symbols=2)


def scenario_held(sc, mode, roots):
    """Context 1's aborted entry held in the ingress while context 1 is reset, then reused.

    Context 2's lead occasion holds the detector. A packet of context 0
    skips its SKIPPED older entries, whose MISSING_DATA results fill the
    job slots, the job register and the result FIFO behind it. Context 1
    aborts its waiting entry H, whose result then waits in the ingress, and
    is reset. The freed entry of H is pushed again by context 1 at once. In
    mode abort the new entry is aborted while H's result is still held, and
    in mode lock it is a beam-mode push whose weight set must stay locked
    after H's result has left.
    """
    cs.ctx_setup(sc, quotas=(SKIPPED + 1, 2, 2, 2))
    tags = sn.Tags(HELD_TAG + 1)
    if mode == "lock":
        sc.use(1)
        probe = held_beam_desc(sc, 0)
        sn.beam_write_set(sc, HELD_WSET, sn.beam_weights_for(sc, probe), HELD_PORTS)

    sc.use(2)
    desc = lead_desc(sc, tags.next(), roots)
    lead = sc.push("lead", desc, sn.random_signal(sc.rng, desc, 10.0, ues=3), expect_reason=0)
    sc.use(0)
    skipped = [sc.push("skipped", cc.small(sc, tags.next()), expect_reason=0)
               for _ in range(SKIPPED)]
    later = sc.push("later", cc.small(sc, tags.next()), expect_reason=0)
    sc.use(1)
    held = sc.push("held", cc.small(sc, HELD_TAG), expect_reason=0)

    # processing order: lead, the skipped entries, later, held
    cs.send(sc, lead)
    cs.send(sc, later)
    assert all(occ.entry.result.status == lm.STATUS_MISSING_DATA for occ in skipped)
    cs.source_reached(sc)
    sc.wait(SETTLE)
    sc.use(1)
    assert sc.abort(HELD_TAG, ordered=True) is held.entry
    sc.context_reset(1)
    sc.context_reset_done(1)
    sc.read(st.REG_STATUS, 0, cc.STATUS_QUEUE_COUNT | st.STATUS_RESETTING)
    cs.ring_again(sc, 1)

    if mode == "abort":
        again = sc.push("again", cc.small(sc, HELD_TAG), expect_reason=0)
        assert sc.abort(HELD_TAG) is again.entry
        cs.wait_all(sc, 0, 1, 2)
        return 0

    desc = held_beam_desc(sc, HELD_TAG)
    again = sn.beam_push(sc, "again", desc, sn.beam_signal(sc, desc))
    sc.weight_read(st.REG_WSTATUS)
    # H's result leaves the ingress before the report of later commits
    cs.wait_all(sc, 0, 2)
    sc.weight_read(st.REG_WSTATUS)
    sc.weight_write(st.REG_WADDR, HELD_WSET << 10)
    assert sc.weight_write(st.REG_WDATA, lm.weight_word((0x123, -0x45))), "set not locked"
    sc.weight_read(st.REG_WSTATUS)
    cs.send(sc, again)
    cs.wait_all(sc, 1)
    return 0


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------


def host_cycles(output, line):
    """Cycles in which the host started each of its lines equal to line."""
    return [int(c) for c in re.findall(rf"^host (\d+) {re.escape(line)}$", output, re.MULTILINE)]


def first_report(output, ctx):
    """AW cycle of the first burst addressed to the ring of a context."""
    found = [b["aw"] for b in pr.bursts(output) if pr.ring_of(b["addr"]) == ctx]
    if not found:
        raise Failure(f"no report of context {ctx}")
    return found[0]


def test_held(runner):
    """Both modes, each checked to have placed its host accesses ahead of the lead report."""
    roots = LEAD_ROOTS[runner.streams]
    abort = f"W {lm.page_address(1, st.REG_CMD):04x} {st.CMD_ABORT | (HELD_TAG << 8):08x}"
    push = f"W {lm.page_address(1, st.REG_CMD):04x} {st.CMD_PUSH:08x}"
    bad = []
    for mode in MODES:
        try:
            out = runner.run(mode, scenario_held, mode, roots, plusargs=["+trace_host"])
        except Failure as failure:
            bad.append(f"mode {mode}: {failure}")
            continue
        lead = first_report(out, 2)
        # the last access of context 1 that must meet H's result in the ingress
        line = abort if mode == "abort" else push
        placed = host_cycles(out, line)
        if len(placed) != 2:
            raise Failure(f"mode {mode}: {len(placed)} host lines {line}, two expected")
        print(f"mode {mode}: new entry {'aborted' if mode == 'abort' else 'pushed'} in cycle "
              f"{placed[1]}, lead report addressed in cycle {lead}")
        if not placed[1] < lead:
            bad.append(f"mode {mode}: the new entry comes after the lead report, "
                       "so the held result has left the ingress")
    if bad:
        raise Failure("; ".join(bad))


def main():
    parser = cc.case_parser(dict(held=test_held))
    args = parser.parse_args()
    runner = cc.case_runner(args, "top_ctx_stale_", (), Runner)
    return cc.run_test(runner, lambda: test_held(runner))


if __name__ == "__main__":
    sys.exit(main())
