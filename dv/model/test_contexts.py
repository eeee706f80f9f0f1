# ============================================================================
# test_contexts.py : property tests of the cell contexts in the model
# ============================================================================

import numpy as np

from dv.model import lnt_model as lm


def small_desc(tag, **fields):
    base = dict(tag=tag, streams_log2=0, symbols=1, ncoh=1, groups=1, roots=[5], ncs=0,
                shifts=1, preambles=1)
    base.update(fields)
    return lm.Descriptor(**base)


def packet(rng, desc, ctx, tlast=True):
    """Beats of a one-stream, one-symbol packet of a context."""
    out = []
    for k in range(desc.row_beats):
        parts = rng.integers(-2000, 2000, 8)
        data = 0
        for j, p in enumerate(parts):
            data |= (int(p) & 0xFFFF) << (16 * j)
        tuser = (desc.tag << 8) | (4 << 16) | (ctx << 22)
        out.append((data, tuser, int(tlast and k == desc.row_beats - 1)))
    return out


def send(block, beats):
    for data, tuser, last in beats:
        block.beat(data, tuser, last)


# ----------------------------------------------------------------------------
# Pages and quotas
# ----------------------------------------------------------------------------


def check_pages():
    assert lm.page_address(None, lm.GLOBAL_CTRL) == 0x0008
    assert [lm.page_address(c, 0x00C) for c in range(4)] == [0x100C, 0x200C, 0x300C, 0x400C]
    assert [lm.quota_address(c) for c in range(4)] == [0x020, 0x024, 0x028, 0x02C]
    assert lm.page_address(3, 0xFFC) < (1 << lm.APB_ADDR_W)
    print("contexts: global page at 0x0000, context c at 0x1000 x (c + 1)")


def check_quotas():
    for contexts, share in ((1, 16), (2, 8), (4, 4)):
        assert lm.Block(16, contexts).quotas == [share] * contexts

    block = lm.Block(16)
    assert block.write_quota(0, 5)
    assert block.quotas == [4, 4, 4, 4]
    assert not block.write_quota(1, 0)
    assert not block.write_quota(0, 8)
    assert block.write_quota(2, 5)
    assert not block.write_quota(3, 4)
    assert block.write_quota(0, 31)
    assert block.quotas == [8, 0, 4, 4] and sum(block.quotas) == 16

    # quota of the context and the shared 16 entries
    tags = iter(range(1, 200))
    for _ in range(8):
        assert block.push(small_desc(next(tags)), ctx=0)[0] == 0
    assert block.push(small_desc(next(tags)), ctx=0)[0] == 1
    assert block.queue_full(0) and not block.queue_full(2)
    assert block.push(small_desc(next(tags)), ctx=1)[0] == 1
    for _ in range(4):
        assert block.push(small_desc(next(tags)), ctx=2)[0] == 0
    assert block.push(small_desc(next(tags)), ctx=2)[0] == 1

    # a quota below the count refuses pushes and keeps the entries
    assert not block.write_quota(0, 2)
    assert block.queued(0) == 8
    block.mark_reported(5, ctx=0)
    assert block.push(small_desc(next(tags)), ctx=0)[0] == 1
    block.mark_reported(6, ctx=0)
    assert block.queued(0) == 2
    assert block.push(small_desc(next(tags)), ctx=0)[0] == 1
    block.mark_reported(7, ctx=0)
    assert block.push(small_desc(next(tags)), ctx=0)[0] == 0
    assert not block.write_quota(0, 0)
    assert block.push(small_desc(next(tags)), ctx=0)[0] == 1

    # sixteen entries of all contexts refuse a push within the quota
    block = lm.Block(16)
    for ctx in (1, 2, 3):
        assert not block.write_quota(ctx, 0)
    assert not block.write_quota(0, 16)
    for tag in range(16):
        assert block.push(small_desc(tag), ctx=0)[0] == 0
    assert not block.write_quota(0, 0) and not block.write_quota(1, 16)
    assert block.push(small_desc(1), ctx=1)[0] == 1
    block.mark_reported(1, ctx=0)
    assert block.push(small_desc(1), ctx=1)[0] == 0
    print("contexts: quota sum at most 16, QUEUE_FULL per quota and for the shared 16 entries")


def check_enables():
    block = lm.Block(16)
    block.contexts[1].enable = 0
    assert block.push(small_desc(1), ctx=1)[0] == 2
    assert block.push(small_desc(1), ctx=0)[0] == 0
    block.global_enable = 0
    assert block.push(small_desc(2), ctx=0)[0] == 2
    block.global_enable = 1
    block.contexts[2].resetting = True
    assert block.push(small_desc(2), ctx=2)[0] == 2
    # QUEUE_FULL comes before DISABLED
    block.write_quota(3, 0)
    block.contexts[3].enable = 0
    assert block.push(small_desc(3), ctx=3)[0] == 1
    print("contexts: DISABLED by the global enable, the context enable and RESETTING")


# ----------------------------------------------------------------------------
# Tags, matching and discards
# ----------------------------------------------------------------------------


def check_tags():
    rng = np.random.default_rng(5)
    block = lm.Block(16)
    a0 = block.push(small_desc(0x40), ctx=0)[1]
    b0 = block.push(small_desc(0x41), ctx=0)[1]
    a1 = block.push(small_desc(0x40), ctx=1)[1]
    assert a1 is not None and a1.seq == 0 and b0.seq == 1
    assert block.push(small_desc(0x40), ctx=0)[0] == 11
    assert block.push(small_desc(0x40), ctx=1)[0] == 11
    assert block.push(small_desc(0x41), ctx=1)[0] == 0

    # a packet of context 1 matches only context 1, whatever waits in context 0
    send(block, packet(rng, small_desc(0x41), 1))
    assert a1.result.status == lm.STATUS_MISSING_DATA
    assert a0.state == "waiting" and b0.state == "waiting"

    # abort is per context, and a dropped occasion becomes ABORTED
    assert block.abort(0x40, ctx=1) is a1
    assert a1.result.status == lm.STATUS_ABORTED and a0.state == "waiting"
    assert block.abort(0x41, ctx=0) is None and block.contexts[0].abort_miss
    assert not block.contexts[1].abort_miss
    assert block.abort(0x40, ctx=0) is a0
    assert a0.result.status == lm.STATUS_ABORTED

    # the header sequence number counts per context
    recs = block.reports()
    seqs = {(e.ctx, e.desc.tag): e.seq for e, _ in recs}
    assert seqs == {(0, 0x40): 0, (0, 0x41): 1, (1, 0x40): 0, (1, 0x41): 1}
    print("contexts: equal tags in two contexts, TAG, matching and abort within the context")


def check_discards():
    rng = np.random.default_rng(6)
    block = lm.Block(16, 2)
    desc = small_desc(0x10)
    entry = block.push(desc, ctx=0)[1]

    # unknown context, counted globally
    send(block, packet(rng, desc, 3))
    assert block.discards_unknown == 1 and block.contexts[0].discards == 0
    assert entry.state == "waiting"

    # disabled context, counted in the context, descriptors stay waiting
    block.contexts[1].enable = 0
    send(block, packet(rng, desc, 1))
    assert block.contexts[1].discards == 1

    # a context change inside a packet truncates it, the new beat starts a packet
    beats = packet(rng, desc, 0)
    send(block, beats[:5])
    send(block, packet(rng, desc, 1))
    assert entry.result.status == lm.STATUS_TRUNCATED
    assert block.contexts[1].discards == 2

    # the resetting context discards too
    block.contexts[1].enable = 1
    block.contexts[1].resetting = True
    send(block, packet(rng, desc, 1))
    assert block.contexts[1].discards == 3
    print("contexts: discards of unknown, disabled and resetting contexts, TRUNCATED on a "
          "context change")


# ----------------------------------------------------------------------------
# Processing order and the service rule
# ----------------------------------------------------------------------------


def check_order():
    rng = np.random.default_rng(7)
    block = lm.Block(16)
    first = [block.push(small_desc(t), ctx=0)[1] for t in (1, 2, 3)]
    second = [block.push(small_desc(t), ctx=1)[1] for t in (1, 2)]

    send(block, packet(rng, small_desc(1), 1))
    send(block, packet(rng, small_desc(2), 0))
    send(block, packet(rng, small_desc(2), 1))
    assert block.abort(3, ctx=0, ordered=True) is None
    block.mark_started(2, ctx=0)
    assert block.abort(3, ctx=0, ordered=True) is first[2]

    # context 1 entered first, then context 0's MISSING_DATA before its own packet
    assert [e.order for e in second] == [0, 3]
    assert [e.order for e in first] == [1, 2, 4]
    assert first[0].result.status == lm.STATUS_MISSING_DATA
    assert first[2].result.status == lm.STATUS_ABORTED
    # within a context the order is the push order
    for group in (first, second):
        orders = [e.order for e in group]
        assert orders == sorted(orders)
    assert [e.ctx for e in block.commit_order()] == [1, 0, 0, 1, 0]

    # an abort not synchronized with the stream leaves no cross-context order
    block = lm.Block(16)
    entry = block.push(small_desc(5), ctx=2)[1]
    block.abort(5, ctx=2)
    assert entry.floating
    print("contexts: processing order from the decided outcomes, push order within a context")


def check_service_rule():
    writer = lm.ReportWriter()
    writer.open_ring(0, 66)
    writer.open_ring(1, 66)
    # context 1 fills its ring with a long report, context 0 keeps going
    writer.offer(1, 0, 60, "c1a")
    writer.offer(0, 1, 1, "c0a")
    writer.offer(1, 2, 10, "c1b")
    writer.offer(0, 3, 65, "c0b")
    writer.offer(0, 4, 1, "c0c")
    assert [n for _, _, n in writer.drain()] == ["c1a", "c0a"]
    writer.consume(0)
    assert [n for _, _, n in writer.drain()] == ["c0b"]
    writer.consume(0)
    assert [n for _, _, n in writer.drain()] == ["c0c"]
    writer.consume(1)
    assert [n for _, _, n in writer.drain()] == ["c1b"]

    # with room everywhere the processing order decides
    writer = lm.ReportWriter()
    for ctx in range(4):
        writer.open_ring(ctx, 1024)
    for order, ctx in enumerate((3, 1, 1, 0, 2, 3)):
        writer.offer(ctx, order, 2, order)
    assert [o for _, o, _ in writer.drain()] == list(range(6))

    # a halted ring holds its own reports only
    writer = lm.ReportWriter()
    writer.open_ring(0, 128)
    writer.open_ring(1, 128)
    writer.halted[0] = 1
    writer.offer(0, 0, 3, "halted")
    writer.offer(0, 1, 3, "behind")
    writer.offer(1, 2, 3, "other")
    assert [n for _, _, n in writer.drain()] == ["other"]
    writer.halted[0] = 0
    assert [n for _, _, n in writer.drain()] == ["halted", "behind"]

    # a disabled ring holds back, a context reset drops
    writer.enable[1] = 0
    writer.offer(1, 3, 1, "disabled")
    writer.offer(0, 4, 1, "zero")
    assert [n for _, _, n in writer.drain()] == ["zero"]
    writer.reset_context(1)
    writer.open_ring(1, 128)
    assert writer.drain() == []
    print("contexts: service rule, a full, halted or disabled ring holds back its own reports")


# ----------------------------------------------------------------------------
# Context reset
# ----------------------------------------------------------------------------


def check_context_reset():
    rng = np.random.default_rng(8)

    def fresh():
        block = lm.Block(16)
        block.contexts[1].weights.ready = [1, 1]
        other = block.push(small_desc(0x30), ctx=0)[1]
        return block, other

    # waiting descriptors are removed, the count and the sequence restart
    block, other = fresh()
    waiting = [block.push(small_desc(t), ctx=1)[1] for t in (1, 2)]
    block.context_reset(1)
    assert all(e.ended for e in waiting) and block.queued(1) == 0
    assert block.push(small_desc(3), ctx=1)[0] == 2
    assert block.abort(1, ctx=1) is None and not block.contexts[1].abort_miss
    block.context_reset_done(1)
    reason, again = block.push(small_desc(1), ctx=1)
    assert reason == 0 and again.seq == 0 and again.section == 1

    # an open packet is ended and discarded up to TLAST, even with a new descriptor
    block, other = fresh()
    open_entry = block.push(small_desc(7), ctx=1)[1]
    beats = packet(rng, small_desc(7), 1)
    send(block, beats[:10])
    assert open_entry.state == "open"
    block.context_reset(1)
    block.context_reset_done(1)
    fresh_entry = block.push(small_desc(7), ctx=1)[1]
    send(block, beats[10:])
    assert fresh_entry.state == "waiting" and open_entry.ended
    assert block.contexts[1].discards == 0
    send(block, packet(rng, small_desc(7), 1))
    assert fresh_entry.state == "complete"

    # complete and started occasions never report, other contexts keep theirs
    block, other = fresh()
    done = block.push(small_desc(9), ctx=1)[1]
    send(block, packet(rng, small_desc(9), 1))
    send(block, packet(rng, small_desc(0x30), 0))
    block.mark_started(1, ctx=1)
    block.context_reset(1)
    assert done.ended
    reports = block.reports()
    assert [e for e, _ in reports] == [other] and reports[0][1] is not None

    # the weight locks of the context are released
    block, other = fresh()
    beam = lm.Descriptor(tag=4, streams_log2=2, ports_log2=3, symbols=2, ncoh=2, groups=1,
                         roots=[25], ncs=13, shifts=4, preambles=4, wset=1)
    assert block.push(beam, ctx=1)[0] == 0 and block.locks(1) == (0, 1)
    assert block.locks(0) == (0, 0)
    assert not block.weight_write(lm.REG_WDATA, 5, ctx=0)
    block.context_reset(1)
    assert block.locks(1) == (0, 0)

    # a report that may commit before the reset stays expected in the old section
    block, other = fresh()
    kept = block.push(small_desc(11), ctx=1)[1]
    lost = block.push(small_desc(12), ctx=1)[1]
    send(block, packet(rng, small_desc(11), 1))
    block.context_reset(1, may_commit=1)
    assert kept.reported and not kept.ended and lost.ended
    marks = [item for kind, item in block.timeline() if kind == "reset"]
    assert marks == [1]
    print("contexts: context reset of waiting, open, complete and started occasions, "
          "locks released, sequence restarted")


def check_weights():
    block = lm.Block(4)
    assert not block.weight_write(lm.REG_WADDR, 1 << 10, ctx=2)
    for beam in range(4):
        assert not block.weight_write(lm.REG_WDATA, 0x100 + beam, ctx=2)
    assert block.contexts[2].weights.written[1][0]
    assert not block.contexts[0].weights.written[1][0]
    assert block.weight_read(lm.REG_WWRITTEN + 8, ctx=2) == 1
    assert block.weight_read(lm.REG_WWRITTEN + 8, ctx=0) == 0
    block.weight_write(lm.REG_WCMD, 2, ctx=2)
    beam = lm.Descriptor(tag=4, streams_log2=2, ports_log2=2, symbols=2, ncoh=2, groups=1,
                         roots=[25], ncs=13, shifts=4, preambles=4, wset=1)
    assert block.push(beam, ctx=0)[0] == 14
    block.push_result_seen(0)
    reason, entry = block.push(beam, ctx=2)
    assert reason == 0 and entry.weights[0][0] == lm.weight_parts(0x100)
    assert block.weight_write(lm.REG_WDATA, 1, ctx=2)
    assert not block.weight_write(lm.REG_WDATA, 1, ctx=3)
    print("contexts: weight sets, written flags, ready bits and locks per context")


def run():
    check_pages()
    check_quotas()
    check_enables()
    check_tags()
    check_discards()
    check_order()
    check_service_rule()
    check_context_reset()
    check_weights()


if __name__ == "__main__":
    run()
