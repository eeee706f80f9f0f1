# ============================================================================
# reuse_cases.py : queue entries used again after a context reset
# ============================================================================
"""Top-level runs in which a queue entry freed by a context reset is pushed
again while work of its ended occasion is still in the block. Every run is
judged by the testbench against the bit-accurate model, and the detector job
trace places each run and shows which entry every occasion took."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import lnt_model as lm  # noqa: E402
from dv.stim import ctx_collisions as cc  # noqa: E402
from dv.stim import ctx_flush_cases as fc  # noqa: E402
from dv.stim import ctx_scenarios as cs  # noqa: E402
from dv.stim import lnt_stim as st  # noqa: E402
from dv.stim import scenarios as sn  # noqa: E402
from dv.stim import stale_result_cases as sr  # noqa: E402

Failure = cc.Failure

LEAD_ROOTS = 64
TRACES = ("+trace_jobs", "+trace_host", "+trace_beats", "+tready_report")
# watchdog of a run against the end of its first run, so a hang costs little
WATCHDOG_FACTOR = 2
WATCHDOG_MARGIN = 20_000


class Runner(cc.Runner):
    """Runner of ctx_collisions with the traces and a watchdog of its own."""

    def run(self, label, scenario, *args, limit=150_000, plusargs=()):
        return super().run(label, scenario, *args,
                           plusargs=[f"+max_cycles={limit}", *TRACES, *plusargs])


# ----------------------------------------------------------------------------
# Trace helpers
# ----------------------------------------------------------------------------


def end_cycle(output):
    found = re.search(r"^reports \d+, records checked, worst latency \d+ cycles, (\d+) cycles$",
                      output, re.MULTILINE)
    if not found:
        raise Failure("no closing line of the testbench")
    return int(found[1])


def watchdog(output):
    return WATCHDOG_FACTOR * end_cycle(output) + WATCHDOG_MARGIN


def reset_access(output, ctx):
    found = re.findall(rf"^context {ctx} reset: access phase in cycle (\d+)$", output,
                       re.MULTILINE)
    if len(found) != 1:
        raise Failure(f"{len(found)} resets of context {ctx}, one expected")
    return int(found[0])


def reset_low(output, ctx):
    found = re.search(rf"^context {ctx} reset: RESETTING read high in cycle \d+ and low in "
                      r"cycle (\d+)$", output, re.MULTILINE)
    if not found:
        raise Failure(f"no end of the reset of context {ctx}")
    return int(found[1])


def job_events(output):
    """Detector trace of ctx_flush_cases, with the padding before "drop" taken out."""
    return fc.job_events(re.sub(r"entry (\d+) +drop", r"entry \1 drop", output))


def jobs_in(events, ctx=None, after=0):
    """Jobs that entered the detector as (cycle, entry, context, status)."""
    out = []
    for kind, cycle, values in events:
        if kind != "in" or cycle < after:
            continue
        entry, job_ctx, status = (int(v) for v in values)
        if ctx is None or job_ctx == ctx:
            out.append((cycle, entry, job_ctx, status))
    return out


def job_out(events, entry, after=0, how=None):
    """First cycle from after in which a job of entry left the detector."""
    return next((cycle for kind, cycle, values in events
                 if kind == "out" and int(values[0]) == entry and cycle >= after
                 and (how is None or values[1] == how)), None)


def corr_start(events, entry, after=0):
    return next((cycle for kind, cycle, values in events
                 if kind == "corr" and int(values[0]) == entry and cycle >= after), None)


def flushes(events, after=0):
    return [(cycle, int(values[0])) for kind, cycle, values in events
            if kind == "flush" and cycle >= after]


def accepted(output):
    """First offer, first beat and last beat of every packet, from the ACCEPT lines."""
    found = {}
    for m in re.finditer(r"^ACCEPT packet (\d+) first offer (\d+) first beat (\d+) last beat "
                         r"(\d+)$", output, re.MULTILINE):
        found[int(m[1])] = dict(offer=int(m[2]), first=int(m[3]), last=int(m[4]))
    for m in re.finditer(r"^TREADY packet (\d+) low (\d+) cycles$", output, re.MULTILINE):
        if int(m[1]) in found:
            found[int(m[1])]["stall"] = int(m[2])
    return found


def host_wait(output, count):
    """Cycle in which the host started its one line WAIT count."""
    found = sr.host_cycles(output, f"WAIT {count}")
    if len(found) != 1:
        raise Failure(f"{len(found)} host lines WAIT {count}, one expected")
    return found[0]


def cmd_line(ctx, value):
    return f"W {lm.page_address(ctx, st.REG_CMD):04x} {value:08x}"


# ----------------------------------------------------------------------------
# Entry of an ended occasion pushed again while its job waits in the detector
# ----------------------------------------------------------------------------

LEAD_TAG = 0x40
X_TAG = 0x41
X2_TAG = 0x42
# the one host line WAIT 7 of a first run, which every other run replaces
MARK_WAIT = 7
# quotas and extra descriptors of the full pool, so that X's entry is the
# only one free after the reset
FULL_QUOTAS = (5, 1, 5, 5)
FULL_FILLERS = {0: 4, 2: 5, 3: 5}
PLAN_RUNS = (
    ("behind", "abort", "restricted", "free"),
    ("behind", "abort", "restricted", "full"),
    ("behind", "abort", "unrestricted", "free"),
    ("behind", "reset", "restricted", "free"),
    ("detect", "abort", "restricted", "free"),
    ("detect", "reset", "restricted", "free"),
)


def lead_desc(sc, tag):
    return sn.build_desc(sc, dict(streams=1, symbols=2, roots=list(range(1, LEAD_ROOTS + 1)),
                                  ncs=13, shifts=1, preambles=LEAD_ROOTS), tag)


def x2_occasion(sc, kind):
    """X2 of either set, with a user strong enough to give detection records."""
    if kind == "restricted":
        desc = sn.rs_desc(sc, dict(roots=[{"du": 150}]), X2_TAG)
        signal = sn.Signal(ues=[sn.Ue(root_entry=0, shift=0, delay=3.0, snr_db=-6.0)],
                           noise_rms=2.0 ** 11)
    else:
        desc = cc.small(sc, X2_TAG)
        signal = fc.strong_signal()
    return sc.push("x2", desc, signal, expect_reason=0)


def scenario_plan(sc, pool, wait=None, command="abort", kind="restricted"):
    """Y of context 0 ahead of X of context 1 in the detector, then X ended and its entry reused.

    Without wait X is reported and X2 follows it, which places the other
    runs. With wait context 1 aborts X (command abort) and is reset wait
    cycles after the source has sent both packets, and X2 is pushed at
    once. In the full pool the other contexts hold every entry but X's.
    """
    full = pool == "full"
    cs.ctx_setup(sc, contexts=None if full else (0, 1), quotas=FULL_QUOTAS if full else None)
    # X takes the lower entry, so a push after Y's commit still finds X's entry first
    sc.use(1)
    x = sc.push("x", cc.small(sc, X_TAG), expect_reason=0)
    sc.use(0)
    desc = lead_desc(sc, LEAD_TAG)
    lead = sc.push("lead", desc, sn.random_signal(sc.rng, desc, 10.0, ues=3), expect_reason=0)
    tags = sn.Tags(0x80)
    if full:
        for ctx, count in FULL_FILLERS.items():
            sc.use(ctx)
            for _ in range(count):
                sc.push("filler", cc.small(sc, tags.next()), expect_reason=0)
        sc.read_global(st.GLOBAL_STATUS, lm.QUEUE_DEPTH << 4, cc.STATUS_QUEUE_COUNT)

    cs.send(sc, lead)
    cs.send(sc, x)
    cs.source_reached(sc)
    sc.wait(wait or MARK_WAIT)
    sc.use(1)
    if wait is None:
        sc.wait_reports(1, 1)
    else:
        if command == "abort":
            assert sc.abort(X_TAG) is x.entry
            sc.read(st.REG_IRQ_STATUS, 0, st.IRQ_ABORT_MISS)
        sc.context_reset(1)
        sc.context_reset_done(1)
        sc.read(st.REG_IRQ_STATUS, 0)
        cs.ring_again(sc, 1)
        if full:
            sc.read_global(st.GLOBAL_STATUS, (lm.QUEUE_DEPTH - 1) << 4, cc.STATUS_QUEUE_COUNT)
    again = x2_occasion(sc, kind)
    cs.send(sc, again)
    records = lm.report_records(again.entry.result, X2_TAG, again.entry.seq)
    assert again.entry.result.status == lm.STATUS_OK and len(records) > 1, \
        "the model gives X2 no detection"
    sc.use(0)
    sc.wait_reports(1, 0)
    sc.use(1)
    sc.wait_reports(1 if wait else 2, 1)
    if full:
        # the fillers are ended, they never receive data
        for ctx in FULL_FILLERS:
            sc.context_reset(ctx)
            sc.context_reset_done(ctx)
    return 0


def plan_windows(output):
    """Cycles of the first run that bound the two placements of the reset."""
    events = job_events(output)
    x_jobs = jobs_in(events, ctx=1)
    if len(x_jobs) != 2:
        raise Failure(f"first run: {len(x_jobs)} jobs of context 1, X and X2 expected")
    x_in, x_entry = x_jobs[0][0], x_jobs[0][1]
    lead_entry = jobs_in(events, ctx=0)[0][1]
    x_corr = corr_start(events, x_entry, x_in)
    lead_out = job_out(events, lead_entry, how="start")
    x_out = job_out(events, x_entry, x_in, "start")
    if None in (x_corr, lead_out, x_out) or not x_in < x_corr < lead_out < x_out:
        raise Failure(f"first run: X's job in {x_in}, correlation {x_corr}, Y's report start "
                      f"{lead_out}, X's report start {x_out}, not in this order")
    return dict(mark=host_wait(output, MARK_WAIT), x_in=x_in, entry=x_entry,
                behind=(x_in, x_corr), detect=(lead_out, x_out))


def test_plan_reuse(runner):
    """Every variant, each placed by the first run of its pool and checked to reuse X's entry."""
    finds = {}
    bad = []
    for place, command, kind, pool in PLAN_RUNS:
        if pool not in finds:
            out = runner.run(f"find_{pool}", scenario_plan, pool)
            finds[pool] = (plan_windows(out), watchdog(out))
            window = finds[pool][0]
            print(f"pool {pool}: X's job in {window['x_in']} (entry {window['entry']}), "
                  f"X waits behind Y from {window['behind'][0]} to {window['behind'][1]}, "
                  f"X in detection from {window['detect'][0]} to {window['detect'][1]}")
        window, limit = finds[pool]
        low, high = window[place]
        wait = (low + high) // 2 - window["mark"]
        if wait <= MARK_WAIT:
            raise Failure(f"{place}: the window from {low} to {high} starts too early")
        label = f"{place}_{command}_{kind}_{pool}"
        try:
            out = runner.run(label, scenario_plan, pool, wait, command, kind, limit=limit)
        except Failure as failure:
            bad.append(f"{label}: {failure}")
            out = (runner.directory / label / "sim.log").read_text()

        # placement and reuse, read from the run whatever its verdict
        events = job_events(out)
        access = reset_access(out, 1)
        first = min([access] + sr.host_cycles(out, cmd_line(1, st.CMD_ABORT | X_TAG << 8)))
        x_jobs = jobs_in(events, ctx=1)
        if not x_jobs or x_jobs[0][:2] != (window["x_in"], window["entry"]):
            raise Failure(f"{label}: X's job moved, so the placement is lost")
        if not (low < first and access < high):
            raise Failure(f"{label}: commands from cycle {first} to {access}, outside "
                          f"{low} to {high}")
        later = [job for job in x_jobs if job[0] > access]
        entry = later[0][1] if later else None
        print(f"{label}: commands from cycle {first} to {access} within {low} to {high}, "
              f"X2 in entry {entry}, X was in entry {window['entry']}")
        if entry != window["entry"]:
            bad.append(f"{label}: X2 took entry {entry}, not X's entry {window['entry']}")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Other contexts beside a result of a reset context held in the ingress
# ----------------------------------------------------------------------------

HELD_TAG = sr.HELD_TAG
# Mode held is the setup of stale_result_cases. In the other modes one
# result fewer is skipped and the packet that skips them is dropped, so the
# results still fill the path behind the lead occasion and hold H's result,
# but a buffer half is free and the ingress is not held closing that packet.
OTHER_SKIPPED = dict(held=sr.SKIPPED, free=sr.SKIPPED - 1, full=sr.SKIPPED - 1)
OTHER_QUOTAS = dict(held=(sr.SKIPPED + 1, 2, 2, 2), free=(sr.SKIPPED, 2, 2, 3),
                    full=(sr.SKIPPED, 1, 1, 5))
# cycles from the last beat sent to the abort, past the lead occasion's job
# entering the detector, which lets the path ahead of the ingress move once
OTHER_SETTLE = dict(held=sr.SETTLE, free=1500, full=1500)
OTHER_PUSHES = 2
# packets of context 3 follow the lead occasion and the skipping packet
FIRST_OTHER = 2
# a beat offered to a gated ingress is taken within three cycles
GATED_TAKE = 3


def scenario_other(sc, mode, stale, roots):
    """Context 1 reset with H's result held in the ingress (stale) or without it, then context 3.

    Context 2's lead occasion holds the detector and the results that
    context 0's packet skips fill the path up to the ingress. Context 1
    aborts its waiting H, whose result is then held, or aborts a tag it does
    not have, which leaves no result but the same host transfers, and is
    reset. Context 3 then pushes and sends two occasions (modes held and
    free). In mode full every entry is taken, so context 3's descriptor
    after the reset goes into H's entry behind an older one of its own, and
    the older one's packet is sent first.
    """
    full = mode == "full"
    cs.ctx_setup(sc, quotas=OTHER_QUOTAS[mode])
    tags = sn.Tags(HELD_TAG + 1)
    sc.use(2)
    desc = sr.lead_desc(sc, tags.next(), roots)
    lead = sc.push("lead", desc, sn.random_signal(sc.rng, desc, 10.0, ues=3), expect_reason=0)
    sc.use(0)
    skipped = [sc.push("skipped", cc.small(sc, tags.next()), expect_reason=0)
               for _ in range(OTHER_SKIPPED[mode])]
    later = sc.push("later", cc.small(sc, tags.next()), expect_reason=0)
    sc.use(1)
    held = sc.push("held", cc.small(sc, HELD_TAG), expect_reason=0)
    sc.use(3)
    older = [sc.push("older", cc.small(sc, tags.next()), expect_reason=0)
             for _ in range(OTHER_QUOTAS[mode][3] if full else 0)]
    sc.read_global(st.GLOBAL_STATUS, sc.block.queued() << 4, cc.STATUS_QUEUE_COUNT)

    cs.send(sc, lead)
    if mode == "held":
        cs.send(sc, later)
    else:
        sc.send(fc.duplicate_row(sc, later), gap_max=0)
    assert all(occ.entry.result.status == lm.STATUS_MISSING_DATA for occ in skipped)
    cs.source_reached(sc)
    sc.wait(OTHER_SETTLE[mode])
    sc.use(1)
    if stale:
        assert sc.abort(HELD_TAG, ordered=True) is held.entry
    else:
        assert sc.abort(HELD_TAG ^ 0x80, expect_hit=False) is None
    sc.context_reset(1)
    sc.context_reset_done(1)

    sc.use(3)
    if full:
        assert not sc.write_quota(1, 0)
        assert not sc.write_quota(3, OTHER_QUOTAS[mode][3] + 1)
    sc.read_global(st.GLOBAL_STATUS, sc.block.queued() << 4, cc.STATUS_QUEUE_COUNT)
    if full:
        new = sc.push("new", cc.small(sc, tags.next()), fc.strong_signal(), expect_reason=0)
        sends = [older[0], new]
        # A packet of context 3 with a tag it does not have, judged while its
        # descriptor in H's entry waits, is discarded at once (interface 2.3)
        _, stray = cc.packet_of(sc, cc.small(sc, tags.next()))
        sc.send(stray, gap_max=0)
    else:
        sends = [sc.push("other", cc.small(sc, tags.next()), fc.strong_signal(),
                         expect_reason=0) for _ in range(OTHER_PUSHES)]
    for occ in sends:
        cs.send(sc, occ)
    first = first_other(mode)
    sc.host.append(f"ACCEPT {first} {first + len(sends) - 1} {1 << 30}")
    cs.wait_all(sc, 0, 2, 3)
    sc.read(st.REG_DISCARDS, sc.block.contexts[3].discards, ctx=3)
    return 0


def first_other(mode):
    """Index of context 3's first timed packet, behind the stray one of mode full."""
    return FIRST_OTHER + (1 if mode == "full" else 0)


def other_events(output, ctx_pushes):
    """Lead report, end of the reset and context 3's pushes, to place a run."""
    lead = sr.first_report(output, 2)
    low = reset_low(output, 1)
    pushes = sr.host_cycles(output, cmd_line(3, st.CMD_PUSH))[ctx_pushes:]
    return lead, low, pushes


def test_reuse_other(runner):
    """Each mode with and without H's result, context 3's packets compared between the two."""
    roots = sr.LEAD_ROOTS[runner.streams]
    bad = []
    for mode in ("held", "free", "full"):
        runs = {}
        for stale in (True, False):
            label = f"{mode}_{'stale' if stale else 'clean'}"
            try:
                runs[stale] = runner.run(label, scenario_other, mode, stale, roots)
            except Failure as failure:
                bad.append(f"{label}: {failure}")
        if len(runs) != 2:
            continue
        older = OTHER_QUOTAS[mode][3] if mode == "full" else 0
        timing = {}
        for stale, out in runs.items():
            lead, low, pushes = other_events(out, older)
            packets = accepted(out)
            timing[stale] = packets
            print(f"mode {mode}, {'stale' if stale else 'clean'}: RESETTING low in {low}, "
                  f"context 3 pushes in {pushes}, lead report addressed in {lead}")
            entries = [job[1] for job in jobs_in(job_events(out), ctx=3)]
            print(f"  entries of context 3: {entries}")
            for index in sorted(packets):
                print(f"  packet {index}: {packets[index]}")
            # H's result leaves only behind the lead report, so it is still held here
            if not (low < lead and pushes and max(pushes) < lead):
                raise Failure(f"mode {mode}: the reset or context 3's pushes come after the "
                              "lead report, so no result is held")
            first = packets.get(first_other(mode))
            if first is None:
                raise Failure(f"mode {mode}: no ACCEPT line of context 3's first packet")
            if mode != "held" and not first["offer"] < lead:
                raise Failure(f"mode {mode}: context 3's first packet is offered after the "
                              "lead report")
            # the clean run must show the packet taken at once, or nothing is compared
            if mode != "held" and not stale and not (
                    first["first"] - first["offer"] <= GATED_TAKE
                    and first["stall"] <= GATED_TAKE and first["last"] < lead):
                raise Failure(f"mode {mode}: context 3's first packet waits without a held "
                              f"result: {first}")
            # the descriptor in H's entry waits until H's result has left
            if mode == "full" and stale:
                new = packets.get(first_other(mode) + 1)
                if new is None or not new["last"] > lead:
                    bad.append(f"mode full: the packet in H's entry is taken before H's result "
                               f"can leave: {new}")
        # Only the first packet is compared. The closing of a later one can
        # wait behind H's result in the path, which the abort put there.
        stale, clean = timing[True][first_other(mode)], timing[False][first_other(mode)]
        if stale != clean:
            what = ("older packet of context 3, a later one in H's entry" if mode == "full"
                    else "first packet of context 3")
            bad.append(f"mode {mode}: {what} taken as {stale} with H's result held, "
                       f"{clean} without it")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Abort of a MISSING_DATA occasion that waits behind its entry's ended job
# ----------------------------------------------------------------------------

FLUSH_TAG = 0x60
# cycles from the last beat sent to the reset, past X's job entering the detector
FLUSH_SETTLE = 3000
# cycles from X3's packet to the aborts
FLUSH_GAP = 200
# setup phases of the aborts of Y, A and B after the bus is held, and the
# first one left for X2
FLUSH_OTHERS = (0, 2, 4)
FLUSH_FIRST = 6
# an abort of X2 this close to the start of its report may hit or miss
FLUSH_RACE = 2


def scenario_flush(sc, x2_setup=None, outcome=None):
    """X2 of context 1 completed as MISSING_DATA in X's entry behind X's ended job, then aborted.

    Context 0's Y holds the detector, and the dropped A of context 2, the
    dropped B of context 3 and X of context 1 wait behind it. Context 1 is
    reset, pushes X2 into X's entry and X3, and X3's packet, dropped too,
    completes X2 as MISSING_DATA, so X2 waits behind X's ended job. Y, A
    and B are aborted in consecutive transfers, and X2 with its setup phase
    x2_setup cycles into the held bus. outcome is hit (ABORTED), miss (the
    report has started) or either. Without x2_setup X2 is not aborted. X4
    and X5 of context 1 then take the freed entries.
    """
    cs.ctx_setup(sc)
    tags = sn.Tags(FLUSH_TAG)
    sc.use(1)
    x = sc.push("x", cc.small(sc, tags.next()), expect_reason=0)
    sc.use(0)
    desc = lead_desc(sc, tags.next())
    lead = sc.push("lead", desc, sn.random_signal(sc.rng, desc, 10.0, ues=3), expect_reason=0)
    others = {}
    for ctx in (2, 3):
        sc.use(ctx)
        others[ctx] = sc.push("other", cc.small(sc, tags.next()), expect_reason=0)

    # processing order: Y, A, B, X
    cs.send(sc, lead)
    for ctx, occ in others.items():
        sc.use(ctx)
        sc.send(fc.duplicate_row(sc, occ), gap_max=0)
    cs.send(sc, x)
    cs.source_reached(sc)
    sc.wait(FLUSH_SETTLE)
    sc.context_reset(1)
    sc.context_reset_done(1)
    cs.ring_again(sc, 1)
    missing = sc.push("x2", cc.small(sc, tags.next()), expect_reason=0)
    dropped = sc.push("x3", cc.small(sc, tags.next()), expect_reason=0)
    sc.send(fc.duplicate_row(sc, dropped), gap_max=0)
    assert missing.entry.result.status == lm.STATUS_MISSING_DATA
    cs.source_reached(sc)
    sc.wait(FLUSH_GAP)

    cc.lock(sc)
    for setup, (ctx, occ) in zip(FLUSH_OTHERS, [(0, lead), (2, others[2]), (3, others[3])]):
        cc.timed_write(sc, f"+{setup}", cc.cmd_address(ctx), st.CMD_ABORT | occ.desc.tag << 8)
        assert sc.block.abort(occ.desc.tag, ctx) is occ.entry
    if x2_setup is not None:
        command = st.CMD_ABORT | missing.desc.tag << 8
        cc.timed_write(sc, f"+{x2_setup}", cc.cmd_address(1), command)
        if outcome == "miss":
            sc.block.mark_started(1, 1)
            assert sc.block.abort(missing.desc.tag, 1) is None
        else:
            processed = lm.report_records(missing.entry.result, missing.desc.tag,
                                          missing.entry.seq)
            assert sc.block.abort(missing.desc.tag, 1) is missing.entry
            if outcome == "either":
                sc.alternatives[id(missing.entry)] = processed
    cc.free(sc)
    for ctx in range(lm.NUM_CONTEXTS):
        if ctx != 1 or outcome != "either":
            miss = st.IRQ_ABORT_MISS if ctx == 1 and outcome == "miss" else 0
            sc.read(st.REG_IRQ_STATUS, miss, st.IRQ_ABORT_MISS, ctx=ctx)
    cs.wait_all(sc, 0, 1, 2, 3)

    sc.use(1)
    again = [sc.push("again", cc.small(sc, tags.next()), fc.strong_signal(), expect_reason=0)
             for _ in range(2)]
    for occ in again:
        cs.send(sc, occ)
    cs.wait_all(sc, 1)
    return 0


def timed_base(output):
    found = re.search(r"^TIMED LOCK (\d+)$", output, re.MULTILINE)
    if not found:
        raise Failure("no TIMED LOCK line")
    return int(found[1])


def flush_events(output):
    """Entries of the run and the cycles of X2's path, from the job trace."""
    events = job_events(output)
    access = reset_access(output, 1)
    mine = jobs_in(events, ctx=1)
    old = [job for job in mine if job[0] < access]
    new = [job for job in mine if job[0] > access]
    if len(old) != 1 or len(new) < 2:
        raise Failure(f"jobs of context 1: {mine}, X before the reset, X2 and X3 after it")
    entry = old[0][1]
    entries = {ctx: jobs_in(events, ctx=ctx)[0][1] for ctx in (0, 2, 3)}
    return dict(events=events, entry=entry, x2=new[0], others=entries,
                drop=job_out(events, entry, access, "drop"),
                start=job_out(events, entry, new[0][0], "start"))


def test_reuse_flush(runner):
    """X2's abort on every cycle from the first after B's to just past the start of its report."""
    out = runner.run("find", scenario_flush)
    base = timed_base(out)
    found = flush_events(out)
    start = found["start"]
    limit = watchdog(out)
    print(f"X in entry {found['entry']}, X2 in entry {found['x2'][1]}, Y, A and B in entries "
          f"{found['others']}; bus held from cycle {base}, X's ended job leaves in "
          f"{found['drop']}, X2's job enters in {found['x2'][0]} and its report starts in "
          f"{start}")
    if found["x2"][1] != found["entry"]:
        raise Failure("X2 does not take X's entry")
    if found["drop"] is None or found["drop"] <= base + FLUSH_FIRST + 1:
        raise Failure("X's ended job leaves before X2 can be aborted")

    bad = []
    reached = 0
    for setup in range(FLUSH_FIRST, start - base + FLUSH_RACE + 2):
        access = base + setup + 1
        outcome = ("hit" if access < start - FLUSH_RACE
                   else "miss" if access > start + FLUSH_RACE else "either")
        label = f"x2_{setup}"
        try:
            out = runner.run(label, scenario_flush, setup, outcome, limit=limit)
        except Failure as failure:
            bad.append(f"X2 aborted in cycle {access} ({outcome}): {failure}")
            out = (runner.directory / label / "sim.log").read_text()
        if timed_base(out) != base:
            raise Failure(f"run {label}: the bus is held from another cycle")
        run = flush_events(out)
        others = [cycle for cycle, entry in flushes(run["events"], base)
                  if entry in run["others"].values() and cycle <= access]
        own = [cycle for cycle, entry in flushes(run["events"], access)
               if entry == run["entry"]]
        behind = run["drop"] is not None and access < run["drop"]
        later = [job for job in jobs_in(run["events"], ctx=1, after=run["x2"][0] + 1)
                 if job[1] == run["entry"]]
        print(f"X2 aborted in cycle {access} ({outcome}): {len(others)} other flushes before, "
              f"own flush in {own[0] if own else None}, X's ended job "
              f"{'still in the detector' if behind else 'gone'}, later jobs of the entry "
              f"{later}")
        if outcome == "hit" and behind and len(others) >= 3 and own:
            reached += 1
        if not later:
            bad.append(f"X2 aborted in cycle {access}: no later occasion of its entry")
    print(f"{reached} runs with X2's flush behind three others and its entry's ended job")
    if not reached:
        bad.append("no run aborts X2 behind three other flushes and its entry's ended job")
    if bad:
        raise Failure("; ".join(bad))

TESTS = {
    "plan_reuse": test_plan_reuse,
    "reuse_other": test_reuse_other,
    "reuse_flush": test_reuse_flush,
}


def main():
    args = cc.case_parser(TESTS).parse_args()
    runner = cc.case_runner(args, "top_ctx_", (), Runner)
    return cc.run_test(runner, lambda: TESTS[args.test](runner))


if __name__ == "__main__":
    sys.exit(main())
