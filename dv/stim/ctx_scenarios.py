# ============================================================================
# ctx_scenarios.py : top-level scenarios of the cell contexts
# ============================================================================

from dv.model import lnt_model as lm
from dv.stim import beams as bm
from dv.stim import lnt_stim as st
from dv.stim import scenarios as sn

RING_BASE = 0x8000_0000
RING_STRIDE = 0x0100_0000
SLOT = 212_500
LATENCY_LIMIT = 106_000
B4 = dict(symbols=12, ncoh=1, roots=[1, 2, 3, 4], ncs=8, shifts=16, preambles=64, kbar=2)


def ring_base(ctx):
    return RING_BASE + RING_STRIDE * ctx


def ring_region(ctx, size):
    return ring_base(ctx), 16 * size


# ----------------------------------------------------------------------------
# Setup and configurations
# ----------------------------------------------------------------------------


def ctx_setup(sc, contexts=None, ring_size=1024, quotas=None):
    """Quotas, global enable and the ring of every named context, all by default."""
    sc.multi = True
    if contexts is None:
        contexts = range(lm.NUM_CONTEXTS)
    sc.read_global(st.GLOBAL_ID, st.ID_VALUE)
    sc.read_global(st.GLOBAL_CAPS, st.caps_value(sc.num_streams, lm.NUM_CONTEXTS))
    if quotas is not None:
        # lower quotas first, so the sum never passes 16
        for ctx in sorted(range(lm.NUM_CONTEXTS), key=lambda c: quotas[c] - sc.block.quotas[c]):
            if quotas[ctx] != sc.block.quotas[ctx]:
                assert not sc.write_quota(ctx, quotas[ctx])
    sc.write_global(st.GLOBAL_CTRL, 1)
    for ctx in contexts:
        size = ring_size[ctx] if isinstance(ring_size, dict) else ring_size
        sc.use(ctx)
        sc.setup_ring(ring_base(ctx), size)
    sc.use(0)
    sc.enable = 1


def service_orders(sc):
    """Model order of every expected report for the service check of the testbench.

    Contexts in sc.unordered are left out of the start-order check, because
    their rings wait, but their order is still known unless it floats.
    """
    orders = []
    for block, _ in sc.sections_done():
        for kind, entry in block.timeline():
            if kind == "reset" or entry.ended:
                continue
            orders.append(-1 if entry.order is None or entry.floating else entry.order)
    sc.outputs["orders.json"] = orders


def ring_again(sc, ctx, size=1024):
    """Ring of a context after its reset, which left it disabled."""
    sc.use(ctx)
    sc.setup_ring(ring_base(ctx), size)


def config_desc(sc, kind, tag, b4=False):
    """Descriptor of one context configuration, a B4 occasion when b4 is set."""
    n = sc.num_streams
    if kind == "direct":
        return sn.build_desc(sc, dict(B4, streams="full") if b4 else
                             dict(streams="full", symbols=2, roots=[1, 2], ncs=13, shifts=8), tag)
    if kind == "beam":
        fields = dict(sn.BEAM_B4) if b4 else dict(symbols=2, roots=[25], ncs=13, shifts=8,
                                                  preambles=8)
        return bm.beam_desc(n, tag, 64, n, sc.ctx & 1, **fields)
    if kind == "free":
        return sn.build_desc(sc, dict(B4, streams="full", cov_src=1) if b4 else
                             dict(streams="full", symbols=8, roots=[5], cov_src=1), tag)
    if kind == "restricted":
        return sn.rs_desc(sc, dict(roots=[{"du": 150}, {"du": 200, "sign": -1}]), tag)
    if kind == "reduced":
        streams = max(1, n // 4)
        return sn.build_desc(sc, dict(B4, streams=streams) if b4 else
                             dict(streams=streams, symbols=4, roots=[7, 8], ncs=13, shifts=8), tag)
    raise ValueError(kind)


def config_signal(sc, kind, desc):
    if kind == "beam":
        return sn.beam_signal(sc, desc, users=2, interferer_db=15.0)
    if kind == "free":
        return sn.band_signal(sc.rng, desc, 15.0, ues=2)
    if kind == "restricted":
        return sn.Signal(ues=[sn.Ue(root_entry=0, shift=0, delay=3.0, snr_db=-12.0)],
                         noise_rms=2.0 ** 11)
    return sn.random_signal(sc.rng, desc, 15.0, ues=2)


def beam_weights(sc, ctx, azimuth):
    """Each context writes set ctx & 1 with a sector of its own."""
    sc.use(ctx)
    probe = bm.beam_desc(sc.num_streams, 0, 64, sc.num_streams, ctx & 1)
    sn.beam_write_set(sc, ctx & 1, bm.sector_weights(bm.planar_array(64), sc.num_streams,
                                                      azimuth, 0.0), 64)
    return probe


def push_config(sc, ctx, kind, tag, b4=False, name=None):
    sc.use(ctx)
    desc = config_desc(sc, kind, tag, b4)
    signal = config_signal(sc, kind, desc)
    if kind == "beam":
        return sn.beam_push(sc, name or kind, desc, signal)
    return sc.push(name or kind, desc, signal, expect_reason=0)


def section_count(sc, ctx):
    """Reports of a context expected so far in its current section."""
    section = sc.block.contexts[ctx].section
    return len([e for e in sc.block.entries if e.ctx == ctx and e.section == section
                and not e.ended])


def wait_all(sc, *contexts):
    for ctx in contexts:
        count = section_count(sc, ctx)
        if count:
            sc.wait_reports(count, ctx)


def source_reached(sc):
    """Host waits until the source has sent everything queued so far."""
    mark = sc.keys
    sc.keys += 1
    sc.source_mark(mark)
    sc.wait_source(mark)


def send(sc, occ, order="natural", gap_max=0):
    sc.send(sc.beats_of(occ, order), gap_max)


def hold_at(sc, beats, cut):
    """Send beats up to cut, then hold the source until the host signals."""
    mark = sc.keys
    sc.keys += 1
    sc.send(beats[:cut], gap_max=0, mark=mark)
    sc.wait_source(mark)
    return beats[cut:]


# ----------------------------------------------------------------------------
# Mixed configurations
# ----------------------------------------------------------------------------


def scenario_ctx_mixed(sc, case):
    """Four contexts interleaved, each with its own configuration and weights."""
    ctx_setup(sc)
    beam_weights(sc, 1, 10.0)
    sc.host.append("MEMSTALL 2 60 60 40")
    kinds = {0: ["direct"], 1: ["beam"], 2: ["free"], 3: ["restricted", "reduced"]}
    tags = sn.Tags(0x10)
    for round_index in range(case.get("rounds", 3)):
        occs = []
        for ctx in [int(c) for c in sc.rng.permutation(4)]:
            options = kinds[ctx]
            kind = options[round_index % len(options)]
            occs.append(push_config(sc, ctx, kind, tags.next()))
        for index in sc.rng.permutation(len(occs)):
            send(sc, occs[int(index)], "random", gap_max=2)
    sc.use(0)
    return 0


# ----------------------------------------------------------------------------
# Equal tags with an abort and a context reset in every phase
# ----------------------------------------------------------------------------


def scenario_ctx_equal_tags(sc, case):
    """Equal tags in three contexts, context 1 aborted and context 2 reset in each phase."""
    ctx_setup(sc, contexts=(0, 1, 2))
    sc.unordered = {1, 2}
    tag = case.get("tag", 0x5A)
    for phase in ("waiting", "open", "processing", "store"):
        sc.comment(f"phase {phase}")
        occs = {}
        for ctx in (0, 1, 2):
            sc.use(ctx)
            occs[ctx] = []
            for k in range(2):
                desc = sn.small_desc(sc, tag + k, streams=min(4, sc.num_streams), symbols=2)
                occs[ctx].append(sc.push(f"c{ctx}", desc, sn.random_signal(sc.rng, desc, 10.0,
                                                                            ues=1),
                                         expect_reason=0))
        if phase in ("processing", "store"):
            # the reports of context 2 stay in the store until its reset
            sc.use(2)
            sc.write_ring(st.REG_CTRL, 1)
        if phase == "store":
            sc.use(1)
            sc.write_ring(st.REG_CTRL, 1)
        if phase == "waiting":
            sc.use(1)
            sc.abort(tag, ordered=False)
            sc.context_reset(2)
            sc.context_reset_done(2)
            ring_again(sc, 2)
            for ctx in (0, 1, 2):
                for occ in occs[ctx]:
                    send(sc, occ)
        elif phase == "open":
            send(sc, occs[0][0])
            rest = hold_at(sc, sc.beats_of(occs[1][0]), 20)
            sc.use(1)
            sc.abort(tag, ordered=True)
            sc.send(rest, gap_max=0)
            rest = hold_at(sc, sc.beats_of(occs[2][0]), 30)
            sc.context_reset(2)
            sc.context_reset_done(2)
            sc.sync()
            sc.send(rest, gap_max=0)
            ring_again(sc, 2)
            for ctx in (0, 1, 2):
                for occ in occs[ctx][1:]:
                    send(sc, occ)
        else:
            for ctx in (0, 1, 2):
                for occ in occs[ctx]:
                    send(sc, occ)
            source_reached(sc)
            sc.use(1)
            if phase == "processing":
                sc.abort_either(occs[1][0], tag)
                sc.host.append("WHOLD 1")
                sc.context_reset(2, deferred=True)
                sc.host.append("WHOLD 0")
            else:
                wait_all(sc, 0)
                sc.wait(40_000)
                sc.block.mark_started(section_count(sc, 1), 1)
                sc.abort(tag, expect_hit=False)
                sc.read(st.REG_IRQ_STATUS, st.IRQ_ABORT_MISS, st.IRQ_ABORT_MISS)
                sc.write(st.REG_IRQ_STATUS, st.IRQ_ABORT_MISS)
                sc.context_reset(2)
                ring_again(sc, 1)
            sc.context_reset_done(2)
            ring_again(sc, 2)
        wait_all(sc, 0, 1, 2)
    sc.use(0)
    return 0


# ----------------------------------------------------------------------------
# One ring stuck, another keeps its latency
# ----------------------------------------------------------------------------


def scenario_ctx_ring_stuck(sc, case):
    """Context 1 full, then halted by DECERR, then disabled after a reset; context 0 on time."""
    ctx_setup(sc, contexts=(0, 1), ring_size={0: 1024, 1: 66}, quotas=[8, 8, 0, 0])
    sc.unordered = {1}
    tags = sn.Tags(0x20)
    long_spec = dict(streams=2, symbols=2, roots=[1, 2, 3, 4], ncs=8, shifts=16,
                     preambles=64, threshold=0)
    slots = case.get("slots", 4)
    base, size = ring_region(1, 66)

    def stuck_occasions(count):
        sc.use(1)
        for _ in range(count):
            desc = sn.build_desc(sc, long_spec, tags.next())
            occ = sc.push("long", desc, sn.random_signal(sc.rng, desc, 10.0, ues=2),
                          expect_reason=0)
            send(sc, occ)
            assert len(lm.report_records(occ.entry.result, desc.tag, 0)) == 65

    for slot in range(slots):
        sc.host.append(f"AT {slot * SLOT + 1000}")
        if slot == 0:
            sc.host.append("STALL 1 1")
            stuck_occasions(3)
            sc.wait_reports(1, 1)
        elif slot == 1:
            sc.host.append(f"MEMERR 1 {base:x} {size:x} 3")
            sc.host.append("STALL 0 1")
        elif slot == 2:
            sc.use(1)
            sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
            sc.context_reset(1)
            sc.host.append("MEMERR 1 0 0 0")
            sc.context_reset_done(1)
            stuck_occasions(2)
        sc.use(0)
        pair = []
        for _ in range(2):
            pair.append(push_config(sc, 0, "direct", tags.next(), b4=True, name="pair"))
        for occ in pair:
            send(sc, occ)
        wait_all(sc, 0)
    sc.host.append(f"AT {slots * SLOT + 1000}")
    sc.use(1)
    sc.context_reset(1)
    sc.context_reset_done(1)
    sc.use(0)
    service_orders(sc)
    return LATENCY_LIMIT


# ----------------------------------------------------------------------------
# A ring that waits for room while the others are served
# ----------------------------------------------------------------------------


def scenario_ctx_wait(sc, case):
    """Reports of context 1 wait for a slow consumer while contexts 0 and 2 stream.

    Context 1 sends two reports of 65 records per round into a ring of 66, so
    the second waits until the consumer frees the first, a set delay after
    reading it. The occasions of contexts 0 and 2 behind them are reported
    during the wait and after it.
    """
    ctx_setup(sc, contexts=(0, 1, 2), ring_size={0: 1024, 1: 66, 2: 1024})
    sc.unordered = {1}
    tags = sn.Tags(0x30)
    long_spec = dict(streams=2, symbols=2, roots=[1, 2, 3, 4], ncs=8, shifts=16,
                     preambles=64, threshold=0)
    # the occasions of the large build take about six times as long
    scale = 1 if sc.num_streams <= 4 else 6
    delays = [scale * delay for delay in case.get("delays", [1000, 1700, 2400, 3100, 3800, 4500])]
    for round_index, delay in enumerate(delays):
        sc.comment(f"round {round_index}, context 1 frees its ring {delay} cycles after reading")
        sc.host.append(f"CONSDELAY {delay} 1")
        sc.use(1)
        occs = []
        for _ in range(2):
            desc = sn.build_desc(sc, long_spec, tags.next())
            occs.append(sc.push("long", desc, sn.random_signal(sc.rng, desc, 10.0, ues=2),
                                expect_reason=0))
        for ctx, kind in ((0, "direct"), (2, "reduced"), (0, "direct"), (2, "direct"),
                          (0, "reduced"), (2, "direct")):
            occs.append(push_config(sc, ctx, kind, tags.next()))
        for occ in occs:
            send(sc, occ, gap_max=2)
        for occ in occs[:2]:
            assert len(lm.report_records(occ.entry.result, occ.desc.tag, 0)) == 65
        wait_all(sc, 0, 1, 2)
    sc.use(0)
    service_orders(sc)
    return 0


# ----------------------------------------------------------------------------
# Quotas
# ----------------------------------------------------------------------------


def scenario_ctx_quota(sc, case):
    """Unmatched descriptors of context 1 use up its quota while context 0 is served."""
    ctx_setup(sc, contexts=(0, 1))
    sc.comment("quota writes refused by the sum rule")
    for ctx, value in ((0, 5), (1, 13), (2, 31)):
        assert sc.write_quota(ctx, value)
    assert not sc.write_quota(2, 0)
    assert not sc.write_quota(3, 0)
    assert not sc.write_quota(1, 6)
    assert sc.write_quota(0, 11)
    assert not sc.write_quota(0, 10)
    for ctx in range(4):
        sc.read_raw(lm.quota_address(ctx), sc.block.quotas[ctx])

    # context 1 fills its quota with descriptors whose packets never come
    sc.use(1)
    tags = sn.Tags(0x40)
    unmatched = []
    for _ in range(sc.block.quotas[1]):
        desc = sn.small_desc(sc, tags.next())
        unmatched.append(sc.push("unmatched", desc, expect_reason=0))
    desc = sn.small_desc(sc, tags.next())
    sc.push("over_quota", desc, expect_reason=1)
    sc.read(st.REG_STATUS, st.STATUS_QUEUE_FULL | (sc.block.queued(1) << 4),
            st.STATUS_QUEUE_FULL | 0x1F0)

    # context 0 is served meanwhile
    served = []
    for _ in range(3):
        for _ in range(2):
            served.append(push_config(sc, 0, "direct", tags.next()))
        for occ in served[-2:]:
            send(sc, occ, "random", gap_max=2)
    sc.use(0)
    sc.wait_reports(len(served), 0)
    sc.read(st.REG_STATUS, 0, st.STATUS_QUEUE_FULL)

    # a quota below the count, then the entries freed by aborts
    assert not sc.write_quota(1, 2)
    sc.use(1)
    sc.push("below_quota", sn.small_desc(sc, tags.next()), expect_reason=1)
    for count, occ in enumerate(unmatched, 1):
        sc.abort(occ.desc.tag)
        sc.wait_reports(count, 1)
    occ = sc.push("after", sn.small_desc(sc, tags.next()),
                  expect_reason=0)
    send(sc, occ)
    assert not sc.write_quota(1, 0)
    sc.push("zero_quota", sn.small_desc(sc, tags.next()), expect_reason=1)
    sc.use(0)
    return 0


# ----------------------------------------------------------------------------
# Context reset in every phase
# ----------------------------------------------------------------------------

RESET_PHASES = ("waiting", "open_direct", "open_beam", "covariance", "whitening",
                "correlation", "store", "write_stall", "write_slverr")


def scenario_ctx_reset(sc, case):
    """Context 1 reset in every phase while contexts 0 and 2 run."""
    ctx_setup(sc, contexts=(0, 1, 2))
    sc.unordered = {1}
    beam_weights(sc, 1, -15.0)
    tags = sn.Tags(0x60)
    base, size = ring_region(1, 1024)
    for phase in case.get("phases", RESET_PHASES):
        sc.comment(f"context reset while {phase}")
        others = [push_config(sc, 0, "direct", tags.next()),
                  push_config(sc, 2, "reduced", tags.next())]
        kind = "beam" if phase == "open_beam" else "direct"
        target = push_config(sc, 1, kind, tags.next(), b4=phase in ("covariance", "whitening",
                                                                    "correlation"))
        send(sc, others[0])
        if phase == "waiting":
            sc.context_reset(1)
            sc.context_reset_done(1)
        elif phase.startswith("open"):
            rest = hold_at(sc, sc.beats_of(target), 40)
            sc.context_reset(1)
            sc.context_reset_done(1)
            sc.sync()
            sc.send(rest, gap_max=0)
        else:
            send(sc, target)
            source_reached(sc)
            if phase == "store":
                sc.use(1)
                sc.write_ring(st.REG_CTRL, 1)
                sc.wait(60_000)
                sc.context_reset(1)
            elif phase.startswith("write"):
                if phase == "write_slverr":
                    sc.host.append(f"MEMERR 2 {base:x} {size:x} 2")
                # no other report may hold the writer while WREADY is held
                wait_all(sc, 0)
                sc.host.append("WHOLD 1")
                sc.host.append("WAITAW 1")
                sc.context_reset(1, deferred=True)
                sc.read(st.REG_STATUS, st.STATUS_RESETTING, st.STATUS_RESETTING, ctx=1)
                sc.host.append("WHOLD 0")
            else:
                fraction = {"covariance": 0.05, "whitening": 0.45, "correlation": 0.75}[phase]
                sc.host.append("WHOLD 1")
                sc.wait(int(fraction * sn.phase_cycles(sc, target.desc)))
                sc.context_reset(1, deferred=True)
                sc.host.append("WHOLD 0")
            sc.context_reset_done(1)
            if phase == "write_slverr":
                sc.host.append("MEMERR 2 0 0 0")
        # the first access after the reset sees the reset state
        sc.use(1)
        sc.read(st.REG_IRQ_STATUS, 0)
        sc.read(st.REG_RING_PROD, 0)
        sc.read(st.REG_CTRL, 1)
        sc.read(st.REG_STATUS, 0, st.STATUS_HALTED | st.STATUS_RESETTING | 0x1F0)
        ring_again(sc, 1)
        if phase == "waiting":
            # The removed descriptor's packet is held until the reset has
            # ended and sent whole before the tag is pushed again, because a
            # packet that starts after the new push belongs to it.
            sc.sync()
            send(sc, target)
            source_reached(sc)
        send(sc, others[1])
        # a push right after the reset reuses the tag of the ended occasion
        send(sc, push_config(sc, 1, "direct", target.desc.tag, name="reuse"))
        wait_all(sc, 0, 1, 2)
    sc.use(0)
    return 0


# ----------------------------------------------------------------------------
# Discards
# ----------------------------------------------------------------------------


def scenario_ctx_discard(sc, case):
    """Packets of disabled, resetting and unknown contexts, a context change in a packet."""
    ctx_setup(sc, contexts=(0, 1, 2))
    tags = sn.Tags(0x70)
    occ = push_config(sc, 0, "direct", tags.next())
    beats = sc.beats_of(occ)

    # disabled context 1: its packet is discarded whatever its tag
    sc.use(1)
    waiting = push_config(sc, 1, "direct", tags.next())
    sc.write(st.REG_CTRL, 2)
    sc.sync()
    send(sc, waiting)
    send(sc, occ)
    source_reached(sc)
    sc.read(st.REG_DISCARDS, sc.block.contexts[1].discards, ctx=1)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_DISCARD, st.IRQ_DISCARD, ctx=1)
    sc.write(st.REG_CTRL, 3, ctx=1)
    sc.sync()
    send(sc, waiting)

    # context 3 was never enabled
    stray = [[data, tuser | (3 << 22), last] for data, tuser, last in beats]
    sc.send(stray, gap_max=0)

    # a context change inside a packet truncates it
    sc.use(0)
    cut = push_config(sc, 0, "direct", tags.next())
    other = push_config(sc, 2, "direct", tags.next())
    head = sc.beats_of(cut)[:25]
    sc.send(head, gap_max=0)
    send(sc, other)
    assert cut.entry.result.status == lm.STATUS_TRUNCATED

    # same tag, other context, inside a packet
    sc.use(2)
    same = push_config(sc, 2, "direct", tags.next())
    sc.use(0)
    twin = sc.push("twin", config_desc(sc, "direct", same.desc.tag), expect_reason=0)
    head = sc.beats_of(twin)[:10]
    sc.send(head, gap_max=0)
    send(sc, same)
    assert twin.entry.result.status == lm.STATUS_TRUNCATED

    # resetting context 2, kept resetting by a burst held on WREADY
    source_reached(sc)
    wait_all(sc, 0, 1, 2)
    before = push_config(sc, 2, "direct", tags.next())
    late = push_config(sc, 2, "direct", tags.next())
    sc.host.append("WHOLD 1")
    send(sc, before)
    sc.host.append("WAITAW 2")
    sc.context_reset(2, deferred=True)
    sc.sync()
    send(sc, late)
    source_reached(sc)
    sc.read(st.REG_STATUS, st.STATUS_RESETTING, st.STATUS_RESETTING, ctx=2)
    sc.read(st.REG_DISCARDS, sc.block.contexts[2].discards, ctx=2)
    assert sc.block.contexts[2].discards == 1
    sc.host.append("WHOLD 0")
    sc.context_reset_done(2)
    sc.read(st.REG_DISCARDS, 1, ctx=2)
    ring_again(sc, 2)
    sc.use(0)
    sc.read(st.REG_DISCARDS, sc.block.contexts[3].discards, ctx=3)
    sc.read_global(st.GLOBAL_DISCARDS, sc.block.discards_unknown)
    return 0


# ----------------------------------------------------------------------------
# rst_ni in mid-traffic
# ----------------------------------------------------------------------------


def scenario_ctx_rst(sc, case):
    """rst_ni with three contexts in flight, then all contexts again."""
    for round_index in range(case.get("rounds", 2)):
        ctx_setup(sc, contexts=(0, 1, 2))
        tags = sn.Tags(0x80 + 16 * round_index)
        occs = []
        for ctx, kind in ((0, "direct"), (1, "reduced"), (2, "free")):
            for _ in range(2):
                occs.append(push_config(sc, ctx, kind, tags.next()))
        for occ in occs[0::2]:
            send(sc, occ)
        for ctx in (0, 1, 2):
            sc.wait_reports(1, ctx)
        send(sc, occs[3])
        cut = sc.beats_of(occs[1])
        sc.send(cut[:len(cut) // 2], gap_max=0)
        sc.wait(500)
        sc.reset({0: 1, 1: 2, 2: 1}, cycles=30)
    ctx_setup(sc)
    tags = sn.Tags(0xC0)
    for ctx, kind in ((0, "direct"), (1, "reduced"), (2, "free"), (3, "direct")):
        send(sc, push_config(sc, ctx, kind, tags.next()))
    sc.use(0)
    return 0


# ----------------------------------------------------------------------------
# Processing time with contexts
# ----------------------------------------------------------------------------

ROTATION = ("direct", "beam", "free", "reduced")


def power_window(sc, name):
    """Domain enables of an idle block with every context and ring enabled."""
    for ctx in range(lm.NUM_CONTEXTS):
        sc.host.append(f"PAUSE {ctx}")
    sc.host.append("WAITIDLE")
    sc.host.append(f"POWER 1 0 {name}")
    sc.wait(500)
    sc.host.append(f"POWER 0 0 {name}")
    for ctx in range(lm.NUM_CONTEXTS):
        sc.host.append(f"RINGGO {ctx}")


def scenario_ctx_rotation(sc, case):
    """Four contexts send their B4 pair in turn, one pair per slot."""
    ctx_setup(sc)
    beam_weights(sc, 1, 5.0)
    tags = sn.Tags(1)
    slots = case.get("slots", 8)
    for slot in range(slots):
        ctx = slot % 4
        sc.host.append(f"AT {slot * SLOT + 10000}")
        pair = [push_config(sc, ctx, ROTATION[ctx], tags.next(), b4=True, name="pair")
                for _ in range(2)]
        for occ in pair:
            send(sc, occ)
        wait_all(sc, ctx)
        if case.get("power"):
            power_window(sc, f"idle_{slot}")
    sc.host.append(f"AT {slots * SLOT + 10000}")
    sc.use(0)
    return LATENCY_LIMIT


def scenario_ctx_shared(sc, case):
    """Two direct-mode contexts send their B4 pairs in the same slot."""
    ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(1)
    slots = case.get("slots", 4)
    report = 0
    for slot in range(slots):
        sc.host.append(f"AT {slot * SLOT + 1000}")
        occs = [push_config(sc, ctx, "direct", tags.next(), b4=True, name="pair")
                for ctx in (0, 0, 1, 1)]
        for occ in occs:
            send(sc, occ)
        packets = [occ.entry.last_packet for occ in occs]
        sc.host.append(f"LINERATE {packets[1]} {packets[3]}")
        for _ in range(2):
            sc.host.append(f"LATLIMIT {report} {LATENCY_LIMIT}")
            report += 1
        report += 2
        wait_all(sc, 0, 1)
    sc.host.append(f"AT {slots * SLOT + 1000}")
    sc.use(0)
    return 0


# ----------------------------------------------------------------------------
# Builds with fewer contexts
# ----------------------------------------------------------------------------


def use_contexts(sc, case):
    """Model the context count of the case, which must match -GNUM_CONTEXTS of the build.

    A mismatch fails at the CAPS read of ctx_setup.
    """
    lm.set_num_contexts(case.get("contexts", 4))
    sc.new_block()


def relabel(beats, ctx):
    """Beats with their TUSER context field set to ctx."""
    return [[data, (tuser & ~(3 << 22)) | (ctx << 22), last] for data, tuser, last in beats]


def unmapped_pages(sc):
    """The first page and quota above the context count complete with PSLVERR."""
    sc.read_error_raw(lm.page_address(lm.NUM_CONTEXTS, st.REG_STATUS))
    sc.read_error_raw(lm.page_address(lm.NUM_CONTEXTS, st.REG_CTRL))
    sc.read_error_raw(lm.quota_address(lm.NUM_CONTEXTS))
    for ctx in range(lm.NUM_CONTEXTS):
        sc.read_raw(lm.quota_address(ctx), lm.default_quota())


def unknown_counters(sc):
    """Discard counters of every page and the global DISCARD bit, then clear it."""
    source_reached(sc)
    sc.wait(8)
    for ctx in range(lm.NUM_CONTEXTS):
        sc.read(st.REG_DISCARDS, sc.block.contexts[ctx].discards, ctx=ctx)
    sc.read_global(st.GLOBAL_DISCARDS, sc.block.discards_unknown)
    # the bit is set by the discards since the last clear
    flag = st.IRQ_DISCARD if sc.block.discards_unknown != getattr(sc, "unknown_cleared", 0) else 0
    sc.unknown_cleared = sc.block.discards_unknown
    sc.read_global(st.GLOBAL_IRQ_STATUS, flag)
    sc.read_global(st.GLOBAL_IRQ_SUMMARY, flag and 0x100, 0x100)
    if flag:
        sc.write_global(st.GLOBAL_IRQ_STATUS, flag)
        sc.read_global(st.GLOBAL_IRQ_STATUS, 0)


def scenario_ctx_unknown(sc, case):
    """Two-context build: packets of contexts 2 and 3 between and inside known packets."""
    use_contexts(sc, case)
    assert lm.NUM_CONTEXTS == 2, "the case needs a build with NUM_CONTEXTS=2"
    ctx_setup(sc)
    sc.write_global(st.GLOBAL_IRQ_ENABLE, st.IRQ_DISCARD)
    unmapped_pages(sc)
    tags = sn.Tags(0x90)

    sc.comment("unknown contexts between packets, with the tags of waiting descriptors")
    first = push_config(sc, 0, "direct", tags.next())
    second = push_config(sc, 1, "reduced", tags.next())
    sc.send(relabel(sc.beats_of(first), 2), gap_max=0)
    send(sc, first, gap_max=2)
    sc.send(relabel(sc.beats_of(second), 3), gap_max=0)
    send(sc, second)
    unknown_counters(sc)

    sc.comment("context change to 2 inside a packet of context 0")
    cut = push_config(sc, 0, "direct", tags.next())
    later = push_config(sc, 1, "direct", tags.next())
    sc.send(sc.beats_of(cut)[:25], gap_max=0)
    sc.send(relabel(sc.beats_of(later), 2), gap_max=0)
    assert cut.entry.result.status == lm.STATUS_TRUNCATED
    send(sc, later)

    sc.comment("context 2 cut by context 3, then a packet of context 1")
    own = push_config(sc, 1, "direct", tags.next())
    beats = sc.beats_of(own)
    sc.send(relabel(beats[:12], 2), gap_max=0)
    sc.send(relabel(beats[12:30], 3), gap_max=0)
    send(sc, own)
    assert own.entry.result.status == lm.STATUS_OK

    sc.comment("context 3 inside a packet of context 1, the rest of it discarded")
    cut = push_config(sc, 1, "direct", tags.next())
    beats = sc.beats_of(cut)
    sc.send(beats[:8], gap_max=0)
    sc.send(relabel(beats[8:20], 3), gap_max=0)
    sc.send(beats[20:], gap_max=0)
    assert cut.entry.result.status == lm.STATUS_TRUNCATED
    unknown_counters(sc)

    sc.comment("both contexts again")
    for ctx, kind in ((0, "direct"), (1, "reduced")):
        send(sc, push_config(sc, ctx, kind, tags.next()), "random", gap_max=2)
    wait_all(sc, 0, 1)
    unknown_counters(sc)
    sc.use(0)
    return 0


def scenario_ctx_single(sc, case):
    """One-context build: traffic, a context reset in processing, traffic again."""
    use_contexts(sc, case)
    assert lm.NUM_CONTEXTS == 1, "the case needs a build with NUM_CONTEXTS=1"
    ctx_setup(sc)
    sc.write_global(st.GLOBAL_IRQ_ENABLE, st.IRQ_DISCARD)
    unmapped_pages(sc)
    tags = sn.Tags(0xB0)
    occs = [push_config(sc, 0, kind, tags.next()) for kind in ("direct", "reduced", "free")]
    send(sc, occs[0], "random", gap_max=2)
    sc.wait_reports(1, 0)

    sc.comment("context reset with two occasions in processing")
    # no report may be committed before the reset
    sc.host.append("WHOLD 1")
    for occ in occs[1:]:
        send(sc, occ, "random", gap_max=2)
    source_reached(sc)
    sc.wait(int(0.5 * sn.phase_cycles(sc, occs[2].desc)))
    sc.context_reset(0, deferred=True)
    sc.host.append("WHOLD 0")
    sc.context_reset_done(0)
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.read(st.REG_RING_PROD, 0)
    sc.read(st.REG_CTRL, 1)
    sc.read(st.REG_STATUS, 0, st.STATUS_HALTED | st.STATUS_RESETTING | 0x1F0)
    ring_again(sc, 0)

    sc.comment("tags reused, and a packet of context 1")
    stray = push_config(sc, 0, "direct", occs[2].desc.tag, name="reuse")
    sc.send(relabel(sc.beats_of(stray), 1), gap_max=0)
    send(sc, stray)
    send(sc, push_config(sc, 0, "free", occs[1].desc.tag, name="reuse"))
    wait_all(sc, 0)
    unknown_counters(sc)
    return 0


# ----------------------------------------------------------------------------
# Transfer at the end of a context reset
# ----------------------------------------------------------------------------

EDGE_TRANSFERS = {"push": (st.REG_CMD, st.CMD_PUSH), "early": (st.REG_CMD, st.CMD_PUSH),
                  "write": (st.REG_CTRL, 3)}


def scenario_ctx_edge(sc, case):
    """Context 1 reset in mid-traffic, then one transfer placed at the end of RESETTING.

    The testbench places the transfer of CTXEDGE with its access phase in the
    cycle given by +ctx_edge_cycle, found by dv/tb/run_ctx_edge.py. Variant
    push and write place it in the first cycle in which RESETTING reads low,
    that is the setup cycle of the first STATUS read that shows it low, and
    variant early one cycle before. The staging of the push is written before the reset, which
    keeps it, but the reset marks the root slot as not written, so a push
    decided normally is refused with ROOTS and one decided while resetting
    with DISABLED. With burst set, the reset falls while a slow burst of the
    report of context 1 is on the bus, so it ends after the last response.
    """
    variant = case["edge"]
    ctx_setup(sc, contexts=(0, 1, 2))
    tags = sn.Tags(0xA0)
    target = push_config(sc, 1, "direct", tags.next())
    others = [push_config(sc, 0, "direct", tags.next()),
              push_config(sc, 2, "reduced", tags.next()),
              push_config(sc, 0, "direct", tags.next())]
    sc.use(1)
    edge_desc = config_desc(sc, "direct", tags.next())
    sc.write_descriptor(edge_desc, write_roots=False)

    # the reset falls after the packet of context 1, with the others streaming
    send(sc, target)
    mark = sc.keys
    sc.keys += 1
    sc.source_mark(mark)
    for occ in others:
        send(sc, occ, gap_max=2)
    sc.wait_source(mark)
    if case.get("burst"):
        sc.host.append("MEMSTALL 1 0 90 100")
        sc.host.append("WAITAW 1")
    else:
        sc.wait(200)

    offset, data = EDGE_TRANSFERS[variant]
    sc.host.append(f"CTXEDGE 1 {sc.address(offset, 1):04x} {data:08x}")
    sc.context_reset(1)
    if variant == "early":
        reason, _ = sc.block.push(edge_desc, sc.roots_written[1], None, 1)
        sc.block.context_reset_done(1)
        assert reason == 2
    else:
        sc.block.context_reset_done(1)
        if variant == "push":
            reason, _ = sc.block.push(edge_desc, sc.roots_written[1], None, 1)
            assert reason == 7
        else:
            sc.block.contexts[1].ring.set_enable(1)
            assert sc.block.contexts[1].ring.enable

    sc.read(st.REG_STATUS, 0, st.STATUS_RESETTING | st.STATUS_HALTED)
    if case.get("burst"):
        sc.host.append("MEMSTALL 1 30 30 12")
    if variant == "write":
        sc.read(st.REG_IRQ_STATUS, 0)
        sc.host.append(f"RING {ring_base(1):010x} 1024{sc.ring_arg(1)}")
        sc.read(st.REG_CTRL, 3)
        sc.read(st.REG_RING_PROD, 0)
        sc.read(st.REG_RING_CONS, 0)
        sc.host.append(f"RINGGO{sc.ring_arg(1)}")
    else:
        sc.wait(2)
        sc.read(st.REG_PUSH_RESULT, (reason << 4) | ((edge_desc.tag & 0xFF) << 8), 0xFFFF)
        sc.block.push_result_seen(1)
        sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
        sc.write(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
        sc.read(st.REG_CTRL, 1)
        sc.read(st.REG_RING_PROD, 0)
        ring_again(sc, 1)

    # the edge push is decided again with its roots written
    sc.use(1)
    occ = sc.push("again", edge_desc, config_signal(sc, "direct", edge_desc), expect_reason=0)
    send(sc, occ)
    wait_all(sc, 0, 1, 2)
    sc.use(0)
    return 0


SCENARIOS = {
    "ctx_mixed": scenario_ctx_mixed,
    "ctx_equal_tags": scenario_ctx_equal_tags,
    "ctx_ring_stuck": scenario_ctx_ring_stuck,
    "ctx_quota": scenario_ctx_quota,
    "ctx_reset": scenario_ctx_reset,
    "ctx_discard": scenario_ctx_discard,
    "ctx_rst": scenario_ctx_rst,
    "ctx_rotation": scenario_ctx_rotation,
    "ctx_shared": scenario_ctx_shared,
    "ctx_unknown": scenario_ctx_unknown,
    "ctx_single": scenario_ctx_single,
    "ctx_edge": scenario_ctx_edge,
    "ctx_wait": scenario_ctx_wait,
}
