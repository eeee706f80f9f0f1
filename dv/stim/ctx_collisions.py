# ============================================================================
# ctx_collisions.py : cell context collisions placed on exact cycles
# ============================================================================
"""Runs the top-level testbench several times for one collision of section
5.6. A first run finds the cycle of an event at the ports, and the runs that
follow place the other request on that cycle and around it. The vectors of
every run come from the bit-accurate model, and the outcome of every offset
is judged here against the row of the specification."""

import argparse
import os
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "unit"))

from shared_build import verilate, verilator_flags  # noqa: E402

from dv.model import lnt_model as lm  # noqa: E402
from dv.stim import ctx_scenarios as cs  # noqa: E402
from dv.stim import lnt_stim as st  # noqa: E402
from dv.stim import scenarios as sn  # noqa: E402
from dv.stim.lnt_stim import Scenario  # noqa: E402

COVERAGE_FLAG = "+verilator+coverage+file+"
TESTBENCH = ["dv/tb/tb_lnt_prach.sv", "dv/tb/tb_ru_source.sv", "dv/tb/tb_axi_mem.sv"]

STATUS_QUEUE_COUNT = 0x1F0
REASON_QUEUE_FULL = 1
REASON_DISABLED = 2
REASON_TAG = 11

# cycles after TLOCK by which every report of a run has committed
FAR = 60_000


class Failure(Exception):
    pass


# ----------------------------------------------------------------------------
# Build and runs
# ----------------------------------------------------------------------------


class Runner:
    def __init__(self, name, streams, directory, seed, params=()):
        self.name = name
        self.streams = streams
        self.directory = Path(directory)
        self.seed = seed
        self.runs = 0
        flags = shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", "")) or [
            f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        self.coverage = None
        self.flags = []
        for flag in flags:
            if flag.startswith(COVERAGE_FLAG):
                self.coverage = flag[len(COVERAGE_FLAG):]
            elif not flag.startswith(("+test_name=", "+test_dir=")):
                self.flags.append(flag)
        self.sim = None
        self.params = list(params)

    def build(self):
        size = "large" if self.streams == 16 else "small"
        command = (["verilator"] + verilator_flags()
                   + ["--top-module", "tb_lnt_prach", "-Irtl", "-o", "sim"] + TESTBENCH
                   + ["-f", f"rtl/lnt_prach_{size}.f", f"-GNUM_STREAMS={self.streams}"]
                   + [f"-G{param}" for param in self.params])
        obj, built = verilate(command, str(self.directory / "obj"), cwd=ROOT,
                              capture_output=True, text=True)
        if built.returncode != 0:
            print(built.stdout[-4000:])
            print(built.stderr[-4000:])
            raise Failure("testbench build failed")
        self.sim = Path(obj) / "sim"

    def run(self, label, scenario, *args, plusargs=()):
        """Vectors of scenario(sc, *args) into a folder of their own, then one simulation."""
        run_name = f"{self.name}.{label}"
        folder = self.directory / label
        sc = Scenario(self.name, self.streams, self.seed * 100 + self.streams)
        limit = scenario(sc, *args)
        sc.finish(str(folder), limit or 0)
        flags = (list(self.flags) + [f"+test_name={run_name}", f"+dir={folder}", "+trace_axi"]
                 + list(plusargs))
        if self.coverage:
            flags.append(f"{COVERAGE_FLAG}{Path(self.coverage).parent / f'coverage_{label}.dat'}")
        self.runs += 1
        try:
            run = subprocess.run([str(self.sim)] + flags, cwd=ROOT, stdout=subprocess.PIPE,
                                 stderr=subprocess.STDOUT, text=True, timeout=1800)
        except subprocess.TimeoutExpired:
            raise Failure(f"run {label} timed out") from None
        (folder / "sim.log").write_text(run.stdout)
        passed = re.search(rf"^PASS {re.escape(run_name)}\s*$", run.stdout, re.MULTILINE)
        errors = re.findall(r"^.*%(?:Error|Fatal).*$", run.stdout, re.MULTILINE)
        if run.returncode != 0 or not passed or errors:
            tail = "\n".join(run.stdout.splitlines()[-25:])
            print(tail)
            first = errors[0].strip() if errors else f"status {run.returncode}"
            raise Failure(f"run {label} failed ({first}), see {folder / 'sim.log'}")
        print(f"run {label} passed")
        return run.stdout


def b_handshakes(output):
    """Cycles of the write responses taken at the ports."""
    return [int(m[1]) for m in re.finditer(r"^port (\d+) aw \d\d w \d\d\d b 11$", output,
                                           re.MULTILINE)]


def timed(output, kind):
    """TIMED lines of one kind as (cycle, address, value, pslverr)."""
    out = []
    for m in re.finditer(rf"^TIMED {kind} (\d+) ([0-9a-f]+) ([0-9a-f]+) (\d)$", output,
                         re.MULTILINE):
        out.append((int(m[1]), int(m[2], 16), int(m[3], 16), int(m[4])))
    return out


def push_result(value):
    return dict(accepted=value & 1, reason=(value >> 4) & 0xF, tag=(value >> 8) & 0xFF)


# ----------------------------------------------------------------------------
# Host helpers
# ----------------------------------------------------------------------------


def lock(sc):
    sc.host.append("TLOCK")


def free(sc):
    sc.host.append("TFREE")


def timed_write(sc, cycle, addr, data, error=0):
    sc.host.append(f"TW {cycle} {addr:04x} {data & 0xFFFFFFFF:08x} {error}")


def timed_read(sc, cycle, addr, data=0, mask=0):
    sc.host.append(f"TR {cycle} {addr:04x} {data & mask:08x} {mask:08x}")


def stage(sc, desc):
    """Staging registers and roots of a push, without the command."""
    sc.write_descriptor(desc)


def cmd_address(ctx):
    return lm.page_address(ctx, st.REG_CMD)


def result_word(reason, tag):
    return (1 if reason == 0 else 0) | (reason << 4) | ((tag & 0xFF) << 8)


def small(sc, tag):
    return sn.small_desc(sc, tag, streams=min(2, sc.num_streams), symbols=2)


def pushed(sc, name, desc, reason, entry, signal=None):
    """Model side of a push made by a timed write, as Scenario.push does it."""
    sc.block.push_result_seen(sc.ctx)
    if reason:
        return None
    sc.root_written = [False] * 64
    rows = st.make_rows(sc.rng, desc, signal or sn.random_signal(sc.rng, desc, 10.0, ues=1))
    sc.sync()
    return st.Occasion(name, desc, rows, entry, signal)


def timed_reset(sc, ctx, cycle, command=st.CMD_RESET, may_commit=0):
    """CMD.RESET as a timed write; CTXRESET must precede the TLOCK of the write."""
    timed_write(sc, cycle, cmd_address(ctx), command)
    sc.block.context_reset(ctx, may_commit)
    sc.roots_written[ctx] = [False] * 64
    sc.deferred_resets.add(ctx)


def arm_reset(sc, ctx):
    sc.multi = True
    sc.host.append(f"CTXRESET {ctx} DEFER")


# ----------------------------------------------------------------------------
# QUOTA write right after a push of its context
# ----------------------------------------------------------------------------


def scenario_quota_push(sc):
    """Quota lowered and raised in the transfer that follows a push."""
    cs.ctx_setup(sc, contexts=(0,))
    tags = sn.Tags(0x30)
    sc.use(0)
    occs = []
    assert not sc.write_quota(0, 2)
    occs.append(sc.push("first", small(sc, tags.next()), expect_reason=0))

    # count 1 of quota 2, the quota lowered to 1 right after the push
    sc.comment("push, then QUOTA 1 with no idle cycle")
    desc = small(sc, tags.next())
    stage(sc, desc)
    lock(sc)
    timed_write(sc, "+0", cmd_address(0), st.CMD_PUSH)
    reason, entry = sc.block.push(desc, sc.root_written, None, 0)
    assert reason == 0
    error = sc.block.write_quota(0, 1)
    assert not error
    timed_write(sc, "+2", lm.quota_address(0), 1, 0)
    timed_read(sc, "+4", lm.page_address(0, st.REG_PUSH_RESULT), result_word(reason, desc.tag),
               0xFFFF)
    free(sc)
    occs.append(pushed(sc, "lowered", desc, reason, entry))
    sc.read(st.REG_STATUS, st.STATUS_QUEUE_FULL | (2 << 4), st.STATUS_QUEUE_FULL | 0x1F0)

    # count 2 of quota 2, the quota raised to 3 right after the push
    sc.comment("push, then QUOTA 3 with no idle cycle")
    assert not sc.write_quota(0, 2)
    desc = small(sc, tags.next())
    stage(sc, desc)
    lock(sc)
    timed_write(sc, "+0", cmd_address(0), st.CMD_PUSH)
    reason, entry = sc.block.push(desc, sc.root_written, None, 0)
    assert reason == REASON_QUEUE_FULL
    error = sc.block.write_quota(0, 3)
    assert not error
    timed_write(sc, "+2", lm.quota_address(0), 3, 0)
    timed_read(sc, "+4", lm.page_address(0, st.REG_PUSH_RESULT), result_word(reason, desc.tag),
               0xFFFF)
    free(sc)
    pushed(sc, "raised", desc, reason, entry)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT, st.IRQ_PUSH_REJECT)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)

    # the staging slot is unchanged, so the same push goes through now
    sc.comment("the refused push again under quota 3")
    sc.write(st.REG_CMD, st.CMD_PUSH)
    reason, entry = sc.block.push(desc, sc.root_written, None, 0)
    assert reason == 0
    sc.wait(1)
    sc.read(st.REG_PUSH_RESULT, result_word(reason, desc.tag), 0xFFFF)
    occs.append(pushed(sc, "again", desc, reason, entry))
    for occ in occs:
        cs.send(sc, occ)
    cs.wait_all(sc, 0)
    return 0


# ----------------------------------------------------------------------------
# Push of one context in the cycle in which another context's report commits
# ----------------------------------------------------------------------------


def commit_push_setup(sc):
    """Context 0 holds all 16 entries above its quota, context 1 none."""
    cs.ctx_setup(sc, contexts=(0, 1), quotas=[16, 0, 0, 0])
    tags = sn.Tags(0x50)
    sc.use(0)
    occ = sc.push("commits", small(sc, tags.next()), expect_reason=0)
    for _ in range(15):
        sc.push("unmatched", small(sc, tags.next()), expect_reason=0)
    assert not sc.write_quota(0, 8)
    assert not sc.write_quota(1, 8)
    sc.read_global(st.GLOBAL_STATUS, 16 << 4, STATUS_QUEUE_COUNT)

    # refused only for the full queue, and left staged
    sc.use(1)
    desc = small(sc, 0x50)
    sc.push("full", desc, expect_reason=REASON_QUEUE_FULL)
    sc.read(st.REG_STATUS, st.STATUS_QUEUE_FULL, st.STATUS_QUEUE_FULL | STATUS_QUEUE_COUNT)
    sc.write(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
    cs.send(sc, occ)
    return desc


def commit_push_finish(sc):
    """Context 1 is reset whatever its push did, context 0 is reported and reset."""
    sc.use(0)
    sc.wait_reports(1, 0)
    sc.use(1)
    arm_reset(sc, 1)
    sc.write(st.REG_CMD, st.CMD_RESET)
    sc.block.context_reset(1)
    sc.roots_written[1] = [False] * 64
    sc.deferred_resets.add(1)
    sc.context_reset_done(1)
    sc.context_reset(0)
    sc.context_reset_done(0)
    sc.read_global(st.GLOBAL_STATUS, 0, STATUS_QUEUE_COUNT)

    # both contexts work again from their reset state
    tags = sn.Tags(0x70)
    for ctx in (0, 1):
        cs.ring_again(sc, ctx)
        occ = sc.push("after", small(sc, tags.next()), expect_reason=0)
        cs.send(sc, occ)
    cs.wait_all(sc, 0, 1)


def timed_chain(sc, transfers):
    """Timed transfers (cycle, kind, arguments) in cycle order, two cycles apart at least."""
    transfers = sorted(transfers, key=lambda t: t[0])
    for first, second in zip(transfers, transfers[1:]):
        assert second[0] - first[0] >= 2, (first, second)
    for cycle, kind, args in transfers:
        if kind == "W":
            timed_write(sc, cycle, *args)
        else:
            timed_read(sc, cycle, *args)


def scenario_commit_push(sc, push_at=None, probes=()):
    """Timed push of context 1 set up in cycle push_at, RING_PROD of context 0 read at probes.

    Without push_at the push is made long after the commit, and the run
    gives the cycles of the write responses of the report.
    """
    desc = commit_push_setup(sc)
    lock(sc)
    if push_at is None:
        timed_write(sc, f"+{FAR}", cmd_address(1), st.CMD_PUSH)
        timed_read(sc, f"+{FAR + 4}", lm.page_address(1, st.REG_PUSH_RESULT))
    else:
        transfers = [(push_at, "W", (cmd_address(1), st.CMD_PUSH)),
                     (push_at + 4, "R", (lm.page_address(1, st.REG_PUSH_RESULT),))]
        transfers += [(cycle, "R", (lm.page_address(0, st.REG_RING_PROD),)) for cycle in probes]
        timed_chain(sc, transfers)
    free(sc)
    # The model takes the commit first. The push outcome is judged from the
    # PUSH_RESULT read above, and the reset of context 1 ends it either way.
    sc.block.mark_reported(1, 0)
    sc.use(1)
    reason, entry = sc.block.push(desc, sc.root_written, None, 1)
    assert reason == 0
    sc.block.push_result_seen(1)
    commit_push_finish(sc)
    return 0


def scenario_commit_tag(sc, push_at=None, probes=()):
    """Push of context 0 with the TAG of its report that commits, set up in cycle push_at."""
    cs.ctx_setup(sc, contexts=(0,))
    tags = sn.Tags(0x58)
    sc.use(0)
    occ = sc.push("commits", small(sc, tags.next()), expect_reason=0)
    desc = small(sc, occ.desc.tag)
    stage(sc, desc)
    cs.send(sc, occ)
    lock(sc)
    if push_at is None:
        timed_write(sc, f"+{FAR}", cmd_address(0), st.CMD_PUSH)
        timed_read(sc, f"+{FAR + 4}", lm.page_address(0, st.REG_PUSH_RESULT))
    else:
        transfers = [(push_at, "W", (cmd_address(0), st.CMD_PUSH)),
                     (push_at + 4, "R", (lm.page_address(0, st.REG_PUSH_RESULT),))]
        transfers += [(cycle, "R", (lm.page_address(0, st.REG_RING_PROD),)) for cycle in probes]
        timed_chain(sc, transfers)
    free(sc)
    # as in scenario_commit_push, the reset ends the push whatever its outcome
    sc.block.mark_reported(1, 0)
    reason, entry = sc.block.push(desc, sc.root_written, None, 0)
    assert reason == 0
    sc.block.push_result_seen(0)
    sc.wait_reports(1, 0)
    sc.context_reset(0)
    sc.context_reset_done(0)
    cs.ring_again(sc, 0)
    occ = sc.push("after", small(sc, occ.desc.tag), expect_reason=0)
    cs.send(sc, occ)
    cs.wait_all(sc, 0)
    return 0


# ----------------------------------------------------------------------------
# Report of a context committed in the cycle of its context reset
# ----------------------------------------------------------------------------


def scenario_commit_reset(sc, reset_at=None, probes=()):
    """Context 0 reset by a CMD write set up in cycle reset_at, around its report's commit.

    Without reset_at the run reads RING_PROD of context 0 at probes, or
    gives the cycles of the report's write responses when probes is empty.
    """
    cs.ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(0x90)
    sc.use(0)
    occ = sc.push("commits", small(sc, tags.next()), expect_reason=0)
    if reset_at is not None:
        arm_reset(sc, 0)
    cs.send(sc, occ)
    lock(sc)
    if reset_at is None:
        for cycle in probes:
            timed_read(sc, cycle, lm.page_address(0, st.REG_RING_PROD))
        if not probes:
            timed_read(sc, f"+{FAR}", lm.page_address(0, st.REG_RING_PROD))
        free(sc)
        sc.wait_reports(1, 0)
        arm_reset(sc, 0)
        sc.write(st.REG_CMD, st.CMD_RESET)
        sc.block.context_reset(0)
        sc.roots_written[0] = [False] * 64
        sc.deferred_resets.add(0)
    else:
        # the report may commit before the reset takes it or not
        timed_reset(sc, 0, reset_at, may_commit=1)
        free(sc)
    sc.context_reset_done(0)

    # reset state, and no late effect of the commit
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.read(st.REG_RING_PROD, 0)
    sc.read(st.REG_STATUS, 0, st.STATUS_RESETTING | STATUS_QUEUE_COUNT | st.STATUS_HALTED)
    sc.wait(300)
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.read(st.REG_RING_PROD, 0)
    sc.read_global(st.GLOBAL_STATUS, 0, STATUS_QUEUE_COUNT)

    # the next report of the context has sequence number 0 at slot 0
    cs.ring_again(sc, 0)
    occ = sc.push("after", small(sc, tags.next()), expect_reason=0)
    cs.send(sc, occ)
    cs.wait_all(sc, 0)
    sc.use(1)
    occ = sc.push("other", small(sc, tags.next()), expect_reason=0)
    cs.send(sc, occ)
    cs.wait_all(sc, 1)
    return 0


def test_commit_reset(runner):
    out = runner.run("find", scenario_commit_reset)
    far = timed(out, "R")[0][0]
    reference = responses_before(out, far)
    if not reference:
        raise Failure("no write response of the report of context 0")
    last_b = reference[-1]
    print(f"last write response of the report in cycle {last_b}")

    prod = {}
    for shift in (0, 1):
        probes = [last_b - 4 + shift + 2 * k for k in range(7)]
        out = runner.run(f"probe{shift}", scenario_commit_reset, None, probes)
        if responses_before(out, last_b + 1) != reference:
            raise Failure(f"run probe{shift}: the report's write responses moved")
        for cycle, _, value, _ in timed(out, "R"):
            prod[cycle] = value
    edge = commit_edge(prod, "commit of context 0")
    commit = edge - 1
    print(f"commit cycle {commit} (RING_PROD shows it to a read set up in cycle {edge}), "
          f"{commit - last_b} cycles after the last write response")

    # access phase of the reset from three cycles before the commit to two after
    bad = []
    for offset in range(-3, 3):
        access = commit + offset
        label = f"reset{offset:+d}"
        try:
            out = runner.run(label, scenario_commit_reset, access - 1)
        except Failure as failure:
            bad.append(f"reset with its access phase {offset:+d} from the commit cycle: {failure}")
            continue
        bound = min(access, last_b + 1)
        if responses_before(out, bound) != [c for c in reference if c < bound]:
            raise Failure(f"run {label}: the report's write responses moved")
        print(f"reset with its access phase {offset:+d} from the commit cycle: reset state "
              "and the next report checked")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Commands in the write of CMD.RESET and while the context is resetting
# ----------------------------------------------------------------------------


def scenario_reset_cmd(sc):
    """RESET with PUSH, ABORT or RESUME in one write, then the three while RESETTING is held."""
    cs.ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(0xA0)
    sc.use(1)
    base, size = cs.ring_region(1, 1024)

    sc.comment("RESET and PUSH in one write")
    sc.push("removed", small(sc, tags.next()), expect_reason=0)
    desc = small(sc, tags.next())
    stage(sc, desc)
    sc.context_reset(1, command=st.CMD_RESET | st.CMD_PUSH)
    sc.context_reset_done(1)
    sc.read(st.REG_PUSH_RESULT, result_word(REASON_DISABLED, desc.tag), 0xFFFF)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
    sc.write(st.REG_IRQ_STATUS, 0xFF)
    cs.ring_again(sc, 1)

    sc.comment("RESET and ABORT of the oldest tag in one write")
    target = sc.push("aborted", small(sc, tags.next()), expect_reason=0)
    sc.context_reset(1, command=st.CMD_RESET | st.CMD_ABORT | (target.desc.tag << 8))
    sc.context_reset_done(1)
    sc.read(st.REG_IRQ_STATUS, 0)
    cs.ring_again(sc, 1)

    sc.comment("RESET and ABORT of another tag in one write")
    other = sc.push("missed", small(sc, tags.next()), expect_reason=0)
    sc.context_reset(1, command=st.CMD_RESET | st.CMD_ABORT | ((other.desc.tag ^ 0x55) << 8))
    sc.context_reset_done(1)
    sc.read(st.REG_IRQ_STATUS, 0)
    cs.ring_again(sc, 1)

    sc.comment("RESET and RESUME in one write with the ring halted")
    halted = sc.push("halted", small(sc, tags.next()), expect_reason=0)
    sc.host.append(f"MEMERR 1 {base:x} {size * 16:x} 3")
    cs.send(sc, halted)
    sc.poll(st.REG_STATUS, st.STATUS_HALTED, st.STATUS_HALTED)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_BUS_ERROR, st.IRQ_BUS_ERROR)
    sc.context_reset(1, command=st.CMD_RESET | st.CMD_RESUME)
    sc.host.append("MEMERR 1 0 0 0")
    sc.context_reset_done(1)
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.wait(2000)
    sc.read(st.REG_RING_PROD, 0)
    sc.read(st.REG_STATUS, 0, st.STATUS_HALTED | st.STATUS_WRITER_BUSY | STATUS_QUEUE_COUNT)
    cs.ring_again(sc, 1)

    sc.comment("PUSH, ABORT and RESUME while RESETTING is held by an issued burst")
    cs.wait_all(sc, 0, 1)
    held = sc.push("held", small(sc, tags.next()), expect_reason=0)
    waiting = sc.push("waiting", small(sc, tags.next()), expect_reason=0)
    sc.host.append("WHOLD 1")
    cs.send(sc, held)
    sc.host.append("WAITAW 1")
    sc.context_reset(1, deferred=True)
    refused = small(sc, tags.next())
    sc.push("refused", refused, expect_reason=REASON_DISABLED)
    sc.abort(waiting.desc.tag, expect_hit=False)
    sc.abort(waiting.desc.tag ^ 0x55, expect_hit=False)
    sc.write(st.REG_CMD, st.CMD_RESUME)
    sc.read(st.REG_STATUS, st.STATUS_RESETTING, st.STATUS_RESETTING)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
    sc.host.append("WHOLD 0")
    sc.context_reset_done(1)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_PUSH_REJECT)
    sc.write(st.REG_IRQ_STATUS, 0xFF)

    # a push after the reset is decided normally and reuses the tags
    cs.ring_again(sc, 1)
    for tag in (held.desc.tag, waiting.desc.tag):
        cs.send(sc, sc.push("after", small(sc, tag), expect_reason=0))
    cs.wait_all(sc, 0, 1)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_REPORT, 0xFF)
    return 0


def test_reset_cmd(runner):
    runner.run("main", scenario_reset_cmd)


# ----------------------------------------------------------------------------
# Weight writes to a set locked by a context that is resetting
# ----------------------------------------------------------------------------

WLOCK_SET = 1
WLOCK_KINDS = ("write", "lock", "status")
WLOCK_END = 320


def wlock_target(sc):
    return WLOCK_SET << 10


def scenario_wlock_reset(sc, shift):
    """Context 1 holds set 1 by a waiting beam push and is reset; one access every two cycles.

    The kinds of WLOCK_KINDS take turns from the cycle after the reset's
    access phase or the one after it, so six runs place each kind on every
    cycle.
    """
    cs.ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(0xC0)
    cs.beam_weights(sc, 1, 20.0)
    sc.weight_write(st.REG_WADDR, wlock_target(sc))
    desc = cs.config_desc(sc, "beam", tags.next())
    assert desc.wset == WLOCK_SET
    sc.push("locking", desc, rows={}, expect_reason=0)
    sc.read(st.REG_WSTATUS, (1 << WLOCK_SET) | (4 << WLOCK_SET), 0xF)
    arm_reset(sc, 1)
    lock(sc)
    wdata = lm.page_address(1, st.REG_WDATA)
    # locked by the accepted push before the reset
    timed_write(sc, "+0", wdata, 0x1111_2222, 1)
    timed_reset(sc, 1, "+2")
    turn = shift // 2
    kinds = WLOCK_KINDS[turn:] + WLOCK_KINDS[:turn]
    for step, cycle in enumerate(range(4 + shift % 2, WLOCK_END, 2)):
        kind = kinds[step % 3]
        at = f"+{cycle}"
        if kind == "write":
            timed_write(sc, at, wdata, 0x4000_0000 | cycle, 2)
        elif kind == "lock":
            timed_read(sc, at, lm.page_address(1, st.REG_WSTATUS))
        else:
            timed_read(sc, at, lm.page_address(1, st.REG_STATUS))
    timed_read(sc, f"+{WLOCK_END + 2}", lm.page_address(1, st.REG_WADDR))
    free(sc)
    sc.context_reset_done(1)

    # direct mode goes on normally after the reset
    cs.ring_again(sc, 1)
    occ = sc.push("after", small(sc, tags.next()), expect_reason=0)
    cs.send(sc, occ)
    cs.wait_all(sc, 1)
    return 0


def test_wlock_reset(runner):
    writes = {}
    locked = {}
    resetting = {}
    access = None
    for shift in range(6):
        out = runner.run(f"shift{shift}", scenario_wlock_reset, shift)
        base = lock_cycle(out)
        if access is None:
            access = base + 3
        elif base + 3 != access:
            raise Failure("the reset moved between runs, so the alignment is lost")
        accepted = 0
        for cycle, addr, value, error in timed(out, "W"):
            if addr == lm.page_address(1, st.REG_WDATA) and cycle > access:
                writes[cycle - access] = error
                accepted += 1 - error
        for cycle, addr, value, _ in timed(out, "R"):
            if addr == lm.page_address(1, st.REG_WSTATUS):
                locked[cycle - access] = (value >> (2 + WLOCK_SET)) & 1
            elif addr == lm.page_address(1, st.REG_STATUS):
                resetting[cycle - access] = (value >> 10) & 1
            elif addr == lm.page_address(1, st.REG_WADDR):
                beams = runner.streams
                expected = WLOCK_SET << 10 | (accepted // beams) << 4 | accepted % beams
                if value != expected:
                    raise Failure(f"run shift{shift}: WADDR {value:x} after {accepted} accepted "
                                  f"writes, expected {expected:x}")

    def edge(samples, name):
        cycles = sorted(samples)
        values = [samples[c] for c in cycles]
        if values != sorted(values, reverse=True):
            raise Failure(f"{name} is set again after it cleared: "
                          f"{[(c, samples[c]) for c in cycles]}")
        high = [c for c in cycles if samples[c]]
        return high[-1] if high else None

    last_error = edge(writes, "PSLVERR of the weight writes")
    last_lock = edge(locked, "WSTATUS.LOCK1")
    last_resetting = edge(resetting, "STATUS.RESETTING")
    print(f"cycles after the reset's access phase: last refused write {last_error}, last "
          f"LOCK1 read high {last_lock}, last RESETTING read high {last_resetting}")
    if last_resetting is None or last_resetting + 1 not in resetting:
        raise Failure("RESETTING is not seen high and then low inside the window")
    if last_error != last_lock:
        raise Failure(f"writes refused up to cycle {last_error} but LOCK1 last read high in "
                      f"cycle {last_lock}")
    if last_error is not None and last_error > last_resetting:
        raise Failure(f"a write set up in cycle {last_error} is refused after RESETTING fell "
                      f"(last read high in cycle {last_resetting})")


# ----------------------------------------------------------------------------
# First beat of a context's packet near the context's reset
# ----------------------------------------------------------------------------

FIRST_RESET = 20


def scenario_first_beat(sc, release_at, model_beats_first):
    """Context 1 reset in cycle +FIRST_RESET, its packet released by the host at release_at."""
    cs.ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(0xD0)
    sc.use(1)
    occ = sc.push("ended", small(sc, tags.next()), expect_reason=0)
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    arm_reset(sc, 1)
    if model_beats_first:
        cs.send(sc, occ)
    lock(sc)
    # the release waits for its cycle beside the reset write
    sc.host.append(f"TSIG +{release_at} {key}")
    timed_write(sc, f"+{FIRST_RESET}", cmd_address(1), st.CMD_RESET)
    sc.block.context_reset(1)
    sc.roots_written[1] = [False] * 64
    sc.deferred_resets.add(1)
    if not model_beats_first:
        cs.send(sc, occ)
    free(sc)
    sc.context_reset_done(1)
    cs.source_reached(sc)

    # the discard count and its interrupt bit, judged by the caller
    lock(sc)
    timed_read(sc, "+0", lm.page_address(1, st.REG_DISCARDS))
    timed_read(sc, "+2", lm.page_address(1, st.REG_IRQ_STATUS))
    free(sc)
    sc.write(st.REG_IRQ_STATUS, 0xFF)

    # the tag is taken again by a new occasion
    cs.ring_again(sc, 1)
    again = sc.push("again", small(sc, occ.desc.tag), expect_reason=0)
    cs.send(sc, again)
    cs.wait_all(sc, 1)
    return 0


def first_beat(output, after):
    for m in re.finditer(r"^beat (\d+) context 1 ", output, re.MULTILINE):
        if int(m[1]) >= after:
            return int(m[1])
    return None


def test_first_beat(runner):
    out = runner.run("find", scenario_first_beat, FIRST_RESET + 200, False,
                     plusargs=["+trace_beats"])
    base = lock_cycle(out)
    access = base + FIRST_RESET + 1
    beat = first_beat(out, base)
    if beat is None:
        raise Failure("no beat of context 1 after the release")
    delay = beat - (base + FIRST_RESET + 200)
    print(f"reset access phase in cycle {access}, first beat {delay} cycles after the release")

    bad = []
    for offset in range(-4, 5):
        label = f"beat{offset:+d}"
        release = FIRST_RESET + 1 + offset - delay
        out = runner.run(label, scenario_first_beat, release, offset < 0,
                         plusargs=["+trace_beats"])
        if lock_cycle(out) != base:
            raise Failure(f"run {label}: the bus was held in another cycle")
        seen = first_beat(out, base)
        if seen != access + offset:
            raise Failure(f"run {label}: first beat in cycle {seen}, wanted {access + offset}")
        reads = {addr: value for _, addr, value, _ in timed(out, "R")}
        discards = reads[lm.page_address(1, st.REG_DISCARDS)]
        irq = reads[lm.page_address(1, st.REG_IRQ_STATUS)]
        print(f"first beat {offset:+d} from the reset's access phase: DISCARDS {discards}, "
              f"IRQ_STATUS {irq:02x}, no report")
        allowed = {0} if offset < -2 else {1} if offset > 2 else {0, 1}
        if discards not in allowed:
            bad.append(f"first beat {offset:+d} from the access phase: DISCARDS {discards}, "
                       f"expected {sorted(allowed)}")
        if bool(irq & st.IRQ_DISCARD) != (discards != 0) or irq & ~st.IRQ_DISCARD:
            bad.append(f"first beat {offset:+d}: IRQ_STATUS {irq:02x} with DISCARDS {discards}")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Packet of an ended occasion arriving after a new push with its tag
# ----------------------------------------------------------------------------


def scenario_reuse_tag(sc):
    """The rest of a packet cut by a context reset arrives after its tag was pushed again."""
    cs.ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(0xE0)
    sc.use(1)
    for cut in (1, 20):
        sc.comment(f"packet cut after {cut} beats")
        occ = sc.push("ended", small(sc, tags.next()), expect_reason=0)
        rest = cs.hold_at(sc, sc.beats_of(occ), cut)
        sc.context_reset(1)
        sc.context_reset_done(1)
        cs.ring_again(sc, 1)
        # the new push is accepted before the rest of the old packet is sent
        new = sc.push("reused", small(sc, occ.desc.tag), expect_reason=0)
        sc.send(rest, gap_max=0)
        cs.source_reached(sc)
        sc.read(st.REG_STATUS, 1 << 4, STATUS_QUEUE_COUNT)
        sc.read(st.REG_DISCARDS, sc.block.contexts[1].discards)
        cs.send(sc, new)
        cs.wait_all(sc, 1)
        sc.write(st.REG_IRQ_STATUS, 0xFF)
    return 0


def test_reuse_tag(runner):
    runner.run("main", scenario_reuse_tag)


# ----------------------------------------------------------------------------
# Reports of two contexts complete while the writer is held
# ----------------------------------------------------------------------------


def scenario_order(sc):
    """Reports of contexts 1 and 0 wait complete behind a held burst of context 2."""
    cs.ctx_setup(sc, contexts=(0, 1, 2))
    tags = sn.Tags(0xF0)
    for first, second in ((1, 0), (0, 1)):
        sc.comment(f"context {first} enters the processing order before context {second}")
        occs = {}
        for ctx in (2, first, second):
            sc.use(ctx)
            occs[ctx] = sc.push(f"c{ctx}", small(sc, tags.next()), expect_reason=0)
        sc.host.append("WHOLD 1")
        cs.send(sc, occs[2])
        sc.host.append("WAITAW 2")
        cs.send(sc, occs[first])
        cs.send(sc, occs[second])
        cs.source_reached(sc)
        sc.wait(20_000)
        sc.host.append("WHOLD 0")
        cs.wait_all(sc, 0, 1, 2)
    sc.use(0)
    return 0


def test_order(runner):
    out = runner.run("main", scenario_order)
    line = re.search(r"^ORDER report starts .*$", out, re.MULTILINE)
    print(line[0] if line else "no ORDER line")


# ----------------------------------------------------------------------------
# First beat of a packet near the push of its descriptor
# ----------------------------------------------------------------------------

PUSH_AT = 20


def packet_of(sc, desc):
    """Rows of desc and its beats on the current context, before any push decision."""
    signal = sn.random_signal(sc.rng, desc, 10.0, ues=1)
    occ = st.Occasion("pushed", desc, st.make_rows(sc.rng, desc, signal), None, signal)
    return occ, sc.beats_of(occ)


def read_discards(sc, ctx):
    """DISCARDS and IRQ_STATUS of a context as timed reads, judged by the caller."""
    lock(sc)
    timed_read(sc, "+0", lm.page_address(ctx, st.REG_DISCARDS))
    timed_read(sc, "+2", lm.page_address(ctx, st.REG_IRQ_STATUS))
    free(sc)
    sc.write(st.REG_IRQ_STATUS, 0xFF)


def close_either(sc, ctx):
    """The context is reset before the occasion could report, whatever the ingress did."""
    sc.context_reset(ctx)
    sc.context_reset_done(ctx)
    sc.read(st.REG_IRQ_STATUS, 0)
    cs.ring_again(sc, ctx)
    occ = sc.push("after", small(sc, 0x7E), expect_reason=0)
    cs.send(sc, occ)


def scenario_push_beat(sc, release_at, mode):
    """Push of context 1 set up in cycle +PUSH_AT, its packet released by the host at release_at.

    mode says how the model takes the first beat: matched, discarded (the
    packet is then sent again and matched) or either (the context is reset).
    """
    cs.ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(0x40)
    sc.use(1)
    desc = small(sc, tags.next())
    stage(sc, desc)
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    occ, beats = packet_of(sc, desc)
    if mode == "discarded":
        sc.send(beats, gap_max=0)
    lock(sc)
    sc.host.append(f"TSIG +{release_at} {key}")
    timed_write(sc, f"+{PUSH_AT}", cmd_address(1), st.CMD_PUSH)
    timed_read(sc, f"+{PUSH_AT + 4}", lm.page_address(1, st.REG_PUSH_RESULT),
               result_word(0, desc.tag), 0xFFFF)
    reason, entry = sc.block.push(desc, sc.root_written, None, 1)
    assert reason == 0
    occ.entry = entry
    if mode != "discarded":
        sc.send(beats, gap_max=0)
    free(sc)
    sc.block.push_result_seen(1)
    sc.root_written = [False] * 64
    cs.source_reached(sc)
    read_discards(sc, 1)

    # the packet again, held until the count was read
    if mode == "discarded":
        sc.sync()
        cs.send(sc, occ)
    elif mode == "either":
        close_either(sc, 1)
    cs.wait_all(sc, 1)
    return 0


def beat_sweep(runner, scenario, event_at, offsets, judge):
    """First beat of context 1 placed on event access phase + offset for every offset.

    judge(offset) gives the expected outcome, matched, discarded or either.
    Returns the failures as text.
    """
    out = runner.run("find", scenario, event_at + 200, "either", plusargs=["+trace_beats"])
    base = lock_cycle(out)
    access = base + event_at + 1
    beat = first_beat(out, base)
    if beat is None:
        raise Failure("no beat of context 1 after the release")
    delay = beat - (base + event_at + 200)
    print(f"access phase in cycle {access}, first beat {delay} cycles after the release")

    bad = []
    for offset in offsets:
        label = f"beat{offset:+d}"
        release = event_at + 1 + offset - delay
        mode = judge(offset)
        try:
            out = runner.run(label, scenario, release, mode, plusargs=["+trace_beats"])
        except Failure as failure:
            bad.append(f"first beat {offset:+d} from the access phase, expected {mode}: {failure}")
            continue
        if lock_cycle(out) != base:
            raise Failure(f"run {label}: the bus was held in another cycle")
        seen = first_beat(out, base)
        if seen != access + offset:
            raise Failure(f"run {label}: first beat in cycle {seen}, wanted {access + offset}")
        reads = {addr: value for _, addr, value, _ in timed(out, "R")}
        discards = reads[lm.page_address(1, st.REG_DISCARDS)]
        irq = reads[lm.page_address(1, st.REG_IRQ_STATUS)]
        outcome = "discarded" if discards == 1 else "matched" if discards == 0 else "?"
        print(f"first beat {offset:+d} from the access phase: DISCARDS {discards}, "
              f"IRQ_STATUS {irq:02x}, {outcome}, expected {mode}")
        if outcome == "?" or (mode != "either" and outcome != mode):
            bad.append(f"first beat {offset:+d} from the access phase: DISCARDS {discards}, "
                       f"expected {mode}")
        if bool(irq & st.IRQ_DISCARD) != (discards != 0):
            bad.append(f"first beat {offset:+d}: IRQ_STATUS {irq:02x} with DISCARDS {discards}")
    return bad


def test_push_beat(runner):
    # Judged at or before the access phase it finds no waiting descriptor, and
    # from two cycles after it the descriptor is always waiting. The two
    # offsets between are left open by the text of section 3.2.
    def judge(offset):
        return "discarded" if offset < 0 else "matched" if offset >= 2 else "either"

    bad = beat_sweep(runner, scenario_push_beat, PUSH_AT, range(-4, 6), judge)
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# First beat near a clear of CTRL.ENABLE of its context
# ----------------------------------------------------------------------------

ENABLE_AT = 20
CTRL_RING = 2


def scenario_enable_beat(sc, release_at, mode):
    """CTRL.ENABLE of context 1 cleared by a write set up in cycle +ENABLE_AT.

    The packet of a waiting descriptor is released by the host at release_at.
    A discarded packet is sent again after ENABLE is set, an open outcome
    ends with a context reset.
    """
    cs.ctx_setup(sc, contexts=(0, 1))
    tags = sn.Tags(0x60)
    sc.use(1)
    desc = small(sc, tags.next())
    signal = sn.random_signal(sc.rng, desc, 10.0, ues=1)
    occ = sc.push("waiting", desc, signal, expect_reason=0)
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    beats = sc.beats_of(occ)
    if mode != "discarded":
        sc.send(beats, gap_max=0)
    lock(sc)
    sc.host.append(f"TSIG +{release_at} {key}")
    timed_write(sc, f"+{ENABLE_AT}", lm.page_address(1, st.REG_CTRL), CTRL_RING)
    sc.block.contexts[1].enable = 0
    if mode == "discarded":
        sc.send(beats, gap_max=0)
    free(sc)
    cs.source_reached(sc)
    read_discards(sc, 1)
    sc.write_ring(st.REG_CTRL, 3)

    # the packet again, held until ENABLE is set
    if mode == "discarded":
        sc.sync()
        cs.send(sc, occ)
    elif mode == "either":
        close_either(sc, 1)
    cs.wait_all(sc, 1)

    # ENABLE cleared inside an open packet, which ends normally
    sc.comment("CTRL.ENABLE cleared inside an open packet")
    occ = sc.push("open", small(sc, tags.next()), expect_reason=0)
    beats = sc.beats_of(occ)
    cut = len(beats) // 3
    rest = cs.hold_at(sc, beats, cut)
    key = sc.keys
    sc.keys += 1
    sc.source.append(f"H {key}")
    sc.send(rest, gap_max=0)
    sc.write_raw(lm.page_address(1, st.REG_CTRL), CTRL_RING)
    sc.host.append(f"SIGNAL {key}")
    sc.block.contexts[1].enable = 0
    cs.source_reached(sc)
    sc.read(st.REG_CTRL, CTRL_RING)
    sc.read(st.REG_DISCARDS, sc.block.contexts[1].discards)
    sc.read(st.REG_IRQ_STATUS, 0, st.IRQ_DISCARD)
    sc.write_ring(st.REG_CTRL, 3)
    cs.wait_all(sc, 1)
    return 0


def test_enable_beat(runner):
    # Judged in the access phase of the write, the beat may still see the old
    # ENABLE, so a beat accepted one cycle before the access phase is left open.
    def judge(offset):
        return "matched" if offset < -1 else "discarded" if offset >= 0 else "either"

    bad = beat_sweep(runner, scenario_enable_beat, ENABLE_AT, range(-4, 5), judge)
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Context reset shortly after an abort whose report waits for the detector
# ----------------------------------------------------------------------------

ABORT_GAPS = (2, 3, 4, 5, 6, 7, 9, 12, 20, 40, 100)


def scenario_abort_reset(sc, gap):
    """Context 1 aborted, then reset with its access phase gap cycles after the abort's.

    Context 0 takes 15 of the 16 queue entries, with two occasions in
    processing, so the abort's report waits behind them and the push after
    the reset can only take the entry the reset freed.
    """
    cs.ctx_setup(sc, contexts=(0, 1), quotas=[15, 1, 0, 0])
    tags = sn.Tags(0x20)
    sc.use(0)
    busy = [sc.push("busy", small(sc, tags.next()), expect_reason=0) for _ in range(2)]
    for _ in range(13):
        sc.push("idle", small(sc, tags.next()), expect_reason=0)
    sc.use(1)
    target = sc.push("aborted", small(sc, tags.next()), expect_reason=0)
    sc.read_global(st.GLOBAL_STATUS, 16 << 4, STATUS_QUEUE_COUNT)
    for occ in busy:
        cs.send(sc, occ)
    cs.source_reached(sc)

    arm_reset(sc, 1)
    lock(sc)
    timed_write(sc, "+0", cmd_address(1), st.CMD_ABORT | (target.desc.tag << 8))
    assert sc.block.abort(target.desc.tag, 1, ordered=True) is target.entry
    timed_reset(sc, 1, f"+{gap}")
    free(sc)
    sc.context_reset_done(1)
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.read(st.REG_STATUS, 0, STATUS_QUEUE_COUNT | st.STATUS_RESETTING)
    sc.read_global(st.GLOBAL_STATUS, 15 << 4, STATUS_QUEUE_COUNT)

    # the only free entry is the one of the ended occasion
    cs.ring_again(sc, 1)
    again = sc.push("again", small(sc, target.desc.tag), expect_reason=0)
    sc.read_global(st.GLOBAL_STATUS, 16 << 4, STATUS_QUEUE_COUNT)
    cs.send(sc, again)
    sc.use(0)
    sc.wait_reports(2, 0)
    sc.context_reset(0)
    sc.context_reset_done(0)
    cs.wait_all(sc, 1)
    sc.use(1)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_REPORT, 0xFF)
    return 0


def test_abort_reset(runner):
    bad = []
    for gap in ABORT_GAPS:
        label = f"reset{gap}"
        try:
            out = runner.run(label, scenario_abort_reset, gap)
        except Failure as failure:
            bad.append(f"reset {gap} cycles after the abort: {failure}")
            continue
        base = lock_cycle(out)
        reset = base + 1 + gap
        responses = [c for c in b_handshakes(out) if c >= base]
        if not responses or responses[0] <= reset:
            raise Failure(f"run {label}: a report of context 0 committed before the reset, "
                          "so the abort's report did not wait")
        print(f"reset {gap} cycles after the abort (access phase {reset}): the next push "
              f"reported normally, first report of context 0 answered in cycle {responses[0]}")
    if bad:
        raise Failure("; ".join(bad))


# ----------------------------------------------------------------------------
# Context reset shortly after a drop whose report waits for the detector
# ----------------------------------------------------------------------------

DROP_GAPS = (1, 2, 3, 4, 6, 9, 20, 60)


def scenario_drop_reset(sc, reset_at=None, long=True):
    """Context 1 dropped by a first beat with a stream out of range, then reset.

    The rest of the packet follows, or with long cleared the failing beat
    carries TLAST and is the whole packet. The reset write is set up in cycle reset_at. Without it the error report
    is committed, and the run gives the cycle of the failing beat.
    """
    cs.ctx_setup(sc, contexts=(0, 1), quotas=[15, 1, 0, 0])
    tags = sn.Tags(0x28)
    sc.use(0)
    busy = [sc.push("busy", small(sc, tags.next()), expect_reason=0) for _ in range(2)]
    for _ in range(13):
        sc.push("idle", small(sc, tags.next()), expect_reason=0)
    sc.use(1)
    target = sc.push("dropped", small(sc, tags.next()), expect_reason=0)
    beats = sc.beats_of(target)
    bad_stream = 3
    beats[0][1] = (beats[0][1] & ~0xF) | bad_stream
    if reset_at is not None:
        arm_reset(sc, 1)
    lock(sc)
    for occ in busy:
        cs.send(sc, occ)
    if not long:
        beats = [[beats[0][0], beats[0][1], 1]]
    sc.send(beats, gap_max=0)
    if reset_at is None:
        timed_read(sc, "+2", lm.page_address(1, st.REG_STATUS))
        free(sc)
        # the error report follows both reports of context 0
        cs.wait_all(sc, 1)
        sc.wait_reports(2, 0)
        sc.context_reset(1)
    else:
        timed_reset(sc, 1, reset_at)
        timed_read(sc, reset_at + 2, lm.page_address(1, st.REG_STATUS))
        free(sc)
    sc.context_reset_done(1)
    sc.read(st.REG_IRQ_STATUS, 0)
    sc.read(st.REG_STATUS, 0, STATUS_QUEUE_COUNT | st.STATUS_RESETTING)
    sc.read_global(st.GLOBAL_STATUS, sc.block.queued() << 4, STATUS_QUEUE_COUNT)

    # the only free entry is the one of the ended occasion
    cs.ring_again(sc, 1)
    again = sc.push("again", small(sc, target.desc.tag), expect_reason=0)
    cs.send(sc, again)
    sc.use(0)
    sc.wait_reports(2, 0)
    sc.context_reset(0)
    sc.context_reset_done(0)
    cs.wait_all(sc, 1)
    sc.use(1)
    sc.read(st.REG_IRQ_STATUS, st.IRQ_REPORT, 0xFF)
    return 0


def test_drop_reset(runner):
    out = runner.run("find", scenario_drop_reset, plusargs=["+trace_beats"])
    base = lock_cycle(out)
    beat = first_beat(out, base)
    if beat is None:
        raise Failure("no beat of context 1")
    judged = beat + 1
    print(f"failing beat accepted in cycle {beat}, judged in cycle {judged}")
    if beat <= base + 4:
        raise Failure("the failing beat comes before the first timed transfer")
    bad = []
    for gap in DROP_GAPS:
        label = f"reset{gap}"
        access = judged + gap
        try:
            out = runner.run(label, scenario_drop_reset, access - 1, plusargs=["+trace_beats"])
        except Failure as failure:
            bad.append(f"reset {gap} cycles after the drop: {failure}")
            continue
        if lock_cycle(out) != base or first_beat(out, base) != beat:
            raise Failure(f"run {label}: the failing beat moved, so the alignment is lost")
        later = [c for c in b_handshakes(out) if c > access]
        if not later:
            raise Failure(f"run {label}: no report of context 0 after the reset")
        print(f"reset {gap} cycles after the drop (access phase {access}): the next push "
              f"reported normally, a report of context 0 answered in cycle {later[0]}")
    if bad:
        raise Failure("; ".join(bad))


def test_drop_short(runner):
    runner.run("main", scenario_drop_reset, None, False, plusargs=["+trace_beats"])


# ----------------------------------------------------------------------------
# Judgement
# ----------------------------------------------------------------------------


def lock_cycle(output):
    m = re.search(r"^TIMED LOCK (\d+)$", output, re.MULTILINE)
    if not m:
        raise Failure("no TIMED LOCK line")
    return int(m[1])


def responses_before(output, cycle):
    return [c for c in b_handshakes(output) if c < cycle]


def commit_edge(prod, what):
    """First setup cycle whose RING_PROD read shows the commit, from reads of every run."""
    if not prod:
        raise Failure(f"{what}: no RING_PROD read")
    shown = sorted(c for c, v in prod.items() if v != 0)
    old = sorted(c for c, v in prod.items() if v == 0)
    if not shown or not old:
        raise Failure(f"{what}: the RING_PROD reads at {sorted(prod)} do not bracket the commit")
    if old[-1] > shown[0]:
        raise Failure(f"{what}: RING_PROD reads are not monotonic: {sorted(prod.items())}")
    if shown[0] - old[-1] != 1:
        raise Failure(f"{what}: commit between setup cycles {old[-1]} and {shown[0]}, "
                      "not resolved to one cycle")
    return shown[0]


def test_quota_push(runner):
    runner.run("main", scenario_quota_push)


def sweep_commit(runner, scenario, ctx, early_reason, early_name):
    """Push of context ctx swept around the commit of the report of context 0."""
    result_addr = lm.page_address(ctx, st.REG_PUSH_RESULT)
    out = runner.run("find", scenario)
    far = timed(out, "W")[0][0]
    reference = responses_before(out, far)
    if not reference:
        raise Failure("no write response of the report of context 0")
    last_b = reference[-1]
    first = timed(out, "R")[-1]
    if not push_result(first[2])["accepted"]:
        raise Failure(f"push long after the commit refused: PUSH_RESULT {first[2]:08x}")
    print(f"last write response of the report in cycle {last_b}, bus held from "
          f"{lock_cycle(out)}")

    results = {}
    prod = {}
    for delta in range(-3, 6):
        push_at = last_b + delta
        out = runner.run(f"push{delta:+d}", scenario, push_at, (push_at - 2, push_at + 2))
        if responses_before(out, last_b + 1) != reference:
            raise Failure(f"run push{delta:+d}: the report's write responses moved, "
                          "so the alignment is lost")
        for cycle, addr, value, _ in timed(out, "R"):
            if addr == lm.page_address(0, st.REG_RING_PROD):
                if cycle in prod and prod[cycle] != value:
                    raise Failure(f"RING_PROD read in cycle {cycle} differs between runs")
                prod[cycle] = value
            elif addr == result_addr:
                results[push_at] = push_result(value)
    edge = commit_edge(prod, "commit of context 0")
    commit = edge - 1
    print(f"commit cycle {commit} (RING_PROD shows it to a read set up in cycle {edge}), "
          f"{commit - last_b} cycles after the last write response")
    bad = []
    for push_at in sorted(results):
        r = results[push_at]
        state = "accepted" if r["accepted"] else f"refused, reason {r['reason']}"
        where = f"push set up {push_at - commit:+d} from the commit cycle"
        print(f"{where}: {state}")
        if push_at >= commit and not r["accepted"]:
            bad.append(f"{where} refused with reason {r['reason']}, expected accepted")
        if push_at <= commit - 2 and (r["accepted"] or r["reason"] != early_reason):
            bad.append(f"{where} {state}, expected {early_name}")
    accepted = [results[p]["accepted"] for p in sorted(results)]
    if accepted != sorted(accepted):
        bad.append(f"outcome is not monotonic in the push cycle: {accepted}")
    if not any(p <= commit - 2 for p in results) or not any(p >= commit for p in results):
        bad.append("the offsets do not reach both sides of the commit")
    if bad:
        raise Failure("; ".join(bad))


def test_commit_push(runner):
    sweep_commit(runner, scenario_commit_push, 1, REASON_QUEUE_FULL, "QUEUE_FULL")


def test_commit_tag(runner):
    sweep_commit(runner, scenario_commit_tag, 0, REASON_TAG, "TAG")


TESTS = {
    "quota_push": test_quota_push,
    "commit_push": test_commit_push,
    "commit_tag": test_commit_tag,
    "commit_reset": test_commit_reset,
    "reset_cmd": test_reset_cmd,
    "wlock_reset": test_wlock_reset,
    "first_beat": test_first_beat,
    "reuse_tag": test_reuse_tag,
    "order": test_order,
    "push_beat": test_push_beat,
    "enable_beat": test_enable_beat,
    "abort_reset": test_abort_reset,
    "drop_reset": test_drop_reset,
    "drop_short": test_drop_short,
}



def case_parser(tests):
    """Arguments that every case driver takes: the case, the build and the run."""
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(tests))
    parser.add_argument("--streams", type=int, required=True)
    parser.add_argument("--name", default=os.environ.get("TEST_NAME"))
    parser.add_argument("--dir", default=os.environ.get("TEST_DIR"))
    parser.add_argument("--seed", type=int, default=int(os.environ.get("TEST_SEED", "1")))
    return parser


def case_runner(args, prefix, params=(), kind=Runner):
    """Runner of the parsed case, named by the prefix unless the harness names it."""
    name = args.name or f"{prefix}{args.test}"
    return kind(name, args.streams, args.dir or f"build/test/{name}", args.seed, params)


def run_test(runner, body):
    """Build once, run the body and print the closing line of the test."""
    try:
        runner.build()
        body()
    except Failure as failure:
        print(f"FAIL {runner.name}: {failure}")
        return 1
    print(f"{runner.runs} runs")
    print(f"PASS {runner.name}")
    return 0

def main():
    args = case_parser(TESTS).parse_args()
    runner = case_runner(args, "top_ctx_coll_")
    return run_test(runner, lambda: TESTS[args.test](runner))


if __name__ == "__main__":
    sys.exit(main())
