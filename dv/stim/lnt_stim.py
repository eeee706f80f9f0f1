# ============================================================================
# lnt_stim.py : radio-unit signals, beats and test scenarios
# ============================================================================

import json
import math
import os
from dataclasses import dataclass, field

import numpy as np

from dv.model import lnt_model as lm

# ----------------------------------------------------------------------------
# Register map
# ----------------------------------------------------------------------------

REG_ID = 0x000
REG_CAPS = 0x004
REG_CTRL = 0x008
REG_CMD = 0x00C
REG_STATUS = 0x010
REG_IRQ_STATUS = 0x014
REG_IRQ_ENABLE = 0x018
REG_PUSH_RESULT = 0x01C
REG_DESC0 = 0x020
REG_CFG = 0x030
REG_TIMEOUT = 0x034
REG_RING_BASE_LO = 0x040
REG_RING_BASE_HI = 0x044
REG_RING_SIZE = 0x048
REG_RING_PROD = 0x04C
REG_RING_CONS = 0x050
REG_DISCARDS = 0x060
REG_WADDR = lm.REG_WADDR
REG_WDATA = lm.REG_WDATA
REG_WCMD = lm.REG_WCMD
REG_WSTATUS = lm.REG_WSTATUS
REG_GATED = 0x080
REG_WWRITTEN = lm.REG_WWRITTEN
REG_ROOT = 0x100

# global page, at page_address(None, offset)
GLOBAL_ID = lm.GLOBAL_ID
GLOBAL_CAPS = lm.GLOBAL_CAPS
GLOBAL_CTRL = lm.GLOBAL_CTRL
GLOBAL_STATUS = lm.GLOBAL_STATUS
GLOBAL_IRQ_STATUS = lm.GLOBAL_IRQ_STATUS
GLOBAL_IRQ_ENABLE = lm.GLOBAL_IRQ_ENABLE
GLOBAL_IRQ_SUMMARY = lm.GLOBAL_IRQ_SUMMARY
GLOBAL_QUOTA = lm.GLOBAL_QUOTA
GLOBAL_DISCARDS = lm.GLOBAL_DISCARDS
GLOBAL_GATED = lm.GLOBAL_GATED

IRQ_REPORT = 1 << 0
IRQ_PUSH_REJECT = 1 << 1
IRQ_OCC_ERROR = 1 << 2
IRQ_DISCARD = 1 << 3
IRQ_ABORT_MISS = 1 << 4
IRQ_BUS_ERROR = 1 << 5
IRQ_RING_FULL = 1 << 6
IRQ_RING_CFG = 1 << 7

STATUS_IDLE = 1 << 0
STATUS_RING_FULL = 1 << 1
STATUS_HALTED = 1 << 2
STATUS_QUEUE_FULL = 1 << 3
STATUS_WRITER_BUSY = 1 << 9
STATUS_RESETTING = 1 << 10

CMD_PUSH = 1 << 0
CMD_ABORT = 1 << 1
CMD_RESUME = 1 << 2
CMD_RESET = 1 << 3

ID_VALUE = 0x4C4E5450
CAPS_VERSION = 5
CAPS_QUEUE_DEPTH = 16
CAPS_PORTS = 64


def caps_value(num_streams, num_contexts=lm.NUM_CONTEXTS):
    """CAPS: version, NUM_STREAMS, queue depth, NUM_CONTEXTS and largest port count."""
    return CAPS_VERSION | (num_streams << 8) | (CAPS_QUEUE_DEPTH << 16) \
        | (num_contexts << 21) | (CAPS_PORTS << 24)


# ----------------------------------------------------------------------------
# Signal synthesis
# ----------------------------------------------------------------------------


@dataclass
class Ue:
    root_entry: int = 0
    shift: int = 0
    delay: float = 0.0
    snr_db: float = 0.0
    taps: int = 1
    freq_error: float = 0.0
    steer: object = None
    doppler_spread: float = 0.0


@dataclass
class Interferer:
    inr_db: float = 20.0
    comb: bool = False
    band: tuple = None
    scs_ratio: int = 1
    root: int = 0
    delay: float = 0.0
    freq_error: float = 0.0


@dataclass
class Signal:
    ues: list = field(default_factory=list)
    interferers: list = field(default_factory=list)
    noise_rms: float = 2.0 ** 12
    mantissa_bits: int = 16
    guard: str = "random"
    copy_stream: int = -1
    raw_override: dict = None


def cyclic_start(desc, u, shift):
    """Start C_v in samples of cyclic shift v of root u, planned in a restricted set."""
    if desc.cs_set == lm.CS_UNRESTRICTED:
        return shift * desc.ncs_eff
    du, _ = lm.shift_distance(u, desc.length)
    starts = lm.shift_plan(du, desc.ncs, desc.cs_set, desc.length)
    assert shift < len(starts), f"root {u} has {len(starts)} shifts, shift {shift} asked"
    return starts[shift]


def zc_sequence(u, length, shift_samples, delay):
    """Unit preamble of root u on its LRA sequence subcarriers."""
    k = np.arange(length)
    gr, gi = lm.zc_reference(u, length)
    ref = (gr + 1j * gi) / 32767.0
    return ref * np.exp(2j * np.pi * k * (shift_samples - delay) / length)


def ue_signal(rng, desc, ue):
    """Received preamble on every stream, shape (streams, symbols, length)."""
    length = desc.length
    k = np.arange(length)
    u = desc.roots[ue.root_entry]
    base = zc_sequence(u, length, cyclic_start(desc, u, ue.shift), ue.delay)
    gains = np.zeros((desc.streams, length), dtype=complex)
    if ue.steer is not None:
        return np.asarray(ue.steer)[:, None, None] * base[None, None, :]
    for tap in range(ue.taps):
        spread = rng.uniform(0.0, 0.4) if tap else 0.0
        weight = (rng.normal(size=desc.streams) + 1j * rng.normal(size=desc.streams))
        weight *= math.sqrt(0.5 / ue.taps)
        gains += weight[:, None] * np.exp(-2j * np.pi * k * spread / length)[None, :]
    return gains[:, None, :] * base[None, None, :]


def ue_offsets(rng, desc, ue):
    """Frequency offset of every symbol of a user in spacings, or a scalar without spread.

    The spread draws one uniform deviation per symbol only when it is set, so
    users without it keep the random draws of every other stimulus.
    """
    if ue.doppler_spread == 0.0:
        return ue.freq_error
    return ue.freq_error + ue.doppler_spread * rng.uniform(-1.0, 1.0, size=desc.symbols)


def ue_row_signal(rng, desc, ue):
    """Preamble of a user on whole rows, shape (streams, symbols, row), offset applied."""
    wave = np.zeros((desc.streams, desc.symbols, desc.row_beats * 4), dtype=complex)
    wave[:, :, desc.kbar:desc.kbar + desc.length] = ue_signal(rng, desc, ue)
    return frequency_shift(desc, wave, ue_offsets(rng, desc, ue))


def synthesize(rng, desc, sig):
    """True-scale complex samples of every row, shape (streams, symbols, row)."""
    if sig.guard == "band":
        return synthesize_band(rng, desc, sig)
    n = desc.streams
    length = desc.length
    row = desc.row_beats * 4
    shape = (n, desc.symbols, length)
    noise = sig.noise_rms * (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)
    total = noise
    for ue in sig.ues:
        amp = sig.noise_rms * 10.0 ** (ue.snr_db / 20.0)
        if ue.freq_error == 0.0 and ue.doppler_spread == 0.0:
            total = total + amp * ue_signal(rng, desc, ue)
        else:
            # the part moved into the guard subcarriers is lost on this path
            wave = ue_row_signal(rng, desc, ue)
            total = total + amp * wave[:, :, desc.kbar:desc.kbar + length]
    ref_power = max([10.0 ** (ue.snr_db / 10.0) for ue in sig.ues] or [1.0])
    for intf in sig.interferers:
        amp = sig.noise_rms * math.sqrt(ref_power) * 10.0 ** (intf.inr_db / 20.0)
        steer = (rng.normal(size=n) + 1j * rng.normal(size=n)) / math.sqrt(2)
        wave = (rng.normal(size=shape[1:]) + 1j * rng.normal(size=shape[1:])) / math.sqrt(2)
        if intf.comb:
            odd = ((np.arange(length) + desc.kbar) % 2) == 1
            wave = wave * odd[None, :] * math.sqrt(2)
        total = total + amp * steer[:, None, None] * wave[None, :, :]
    if sig.copy_stream >= 0:
        total[sig.copy_stream + 1] = total[sig.copy_stream]
    full = np.zeros((n, desc.symbols, row), dtype=complex)
    full[:, :, desc.kbar:desc.kbar + length] = total
    guard = np.ones(row, dtype=bool)
    guard[desc.kbar:desc.kbar + length] = False
    if sig.guard == "random":
        g = sig.noise_rms * 4 * (rng.normal(size=(n, desc.symbols, row)) + 1j * rng.normal(size=(n, desc.symbols, row)))
        full[:, :, guard] = g[:, :, guard]
    return full, guard


# ----------------------------------------------------------------------------
# Whole rows through the time domain
# ----------------------------------------------------------------------------

CARRIER_HZ = 2.0e9
OSCILLATOR_PPM = 0.1
DOPPLER_HZ = 185.0


def frequency_error(rng, spacing_hz):
    """Oscillator error of either sign plus a Doppler shift, in subcarrier spacings.

    The Doppler shift is drawn up to that of 100 km/h at the carrier.
    """
    hz = OSCILLATOR_PPM * 1e-6 * CARRIER_HZ * rng.choice([-1.0, 1.0])
    hz += rng.uniform(-DOPPLER_HZ, DOPPLER_HZ)
    return float(hz / spacing_hz)


# The PRACH symbol window is sampled at WINDOW_OVERSAMPLE times the row width,
# with the row placed at a multiple of every OFDM spacing ratio used.
WINDOW_OVERSAMPLE = 4
NORMAL_CP = 144 / 2048


def window_geometry(desc):
    row = desc.row_beats * 4
    return row, WINDOW_OVERSAMPLE * row, 3 * row // 2


def frequency_shift(desc, rows, error):
    """Row spectra (..., symbols, row) received with a frequency error in subcarrier spacings.

    The preamble repeats without a cyclic prefix between its symbols, so the
    phase of the error runs on across symbols. The error is one value, or one
    per symbol, whose phase then accumulates symbol by symbol.
    """
    if np.ndim(error) == 0 and error == 0.0:
        return rows
    row, size, base = window_geometry(desc)
    grid = np.zeros(rows.shape[:-1] + (size,), dtype=complex)
    grid[..., base:base + row] = rows
    time = np.fft.ifft(grid, axis=-1)
    if np.ndim(error) == 0:
        sample = np.arange(size) / size + np.arange(rows.shape[-2])[:, None]
        time *= np.exp(2j * np.pi * error * sample)
    else:
        error = np.asarray(error, dtype=float)
        start = np.concatenate([[0.0], np.cumsum(error)[:-1]])
        cycles = start[:, None] + error[:, None] * (np.arange(size) / size)[None, :]
        time *= np.exp(2j * np.pi * cycles)
    return np.fft.fft(time, axis=-1)[..., base:base + row]


def ofdm_rows(rng, desc, first, count, scs_ratio, start):
    """Row spectra (symbols, row) of an OFDM signal seen through the PRACH windows.

    The signal holds QPSK on row subcarriers first to first + count - 1, with a
    subcarrier spacing scs_ratio times the PRACH spacing and a normal cyclic
    prefix. Its symbols start start samples before the first window, so its
    symbol boundaries fall inside the windows and leak across the row. Power
    is one per row subcarrier of its band.
    """
    row, size, base = window_geometry(desc)
    length = size // scs_ratio
    prefix = int(round(length * NORMAL_CP))
    total = desc.symbols * size + start
    count_ofdm = total // (length + prefix) + 1
    carriers = (base + first) // scs_ratio + np.arange(count // scs_ratio)
    grid = np.zeros((count_ofdm, length), dtype=complex)
    qpsk = (rng.choice([-1.0, 1.0], (count_ofdm, carriers.size))
            + 1j * rng.choice([-1.0, 1.0], (count_ofdm, carriers.size)))
    grid[:, carriers] = qpsk
    time = np.fft.ifft(grid, axis=-1)
    time = np.concatenate([time[:, length - prefix:], time], axis=1).reshape(-1)
    windows = time[start:start + desc.symbols * size].reshape(desc.symbols, size)
    spectrum = np.fft.fft(windows, axis=-1)
    power = np.mean(np.abs(spectrum[:, base + first:base + first + count]) ** 2)
    return spectrum[:, base:base + row] / math.sqrt(power)


def zc_row(desc, u, shift_samples, delay):
    """Unit preamble of root u on the sequence subcarriers of a row."""
    full = np.zeros(desc.row_beats * 4, dtype=complex)
    full[desc.kbar:desc.kbar + desc.length] = zc_sequence(u, desc.length, shift_samples, delay)
    return full


def synthesize_band(rng, desc, sig):
    """Rows whose guard subcarriers carry the same disturbance as the sequence.

    Noise and interferers cover the whole row, and a frequency error leaks
    every preamble into the guard subcarriers.
    """
    n = desc.streams
    row = desc.row_beats * 4
    shape = (n, desc.symbols, row)
    total = sig.noise_rms * (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)
    sequence = slice(desc.kbar, desc.kbar + desc.length)

    # preambles
    for ue in sig.ues:
        amp = sig.noise_rms * 10.0 ** (ue.snr_db / 20.0)
        total += amp * ue_row_signal(rng, desc, ue)

    # interferers
    ref_power = max([10.0 ** (ue.snr_db / 10.0) for ue in sig.ues] or [1.0])
    for intf in sig.interferers:
        amp = sig.noise_rms * math.sqrt(ref_power) * 10.0 ** (intf.inr_db / 20.0)
        steer = (rng.normal(size=n) + 1j * rng.normal(size=n)) / math.sqrt(2)
        if intf.root:
            wave = np.tile(zc_row(desc, intf.root, 0, intf.delay), (desc.symbols, 1))
            wave = frequency_shift(desc, wave, intf.freq_error)
        elif intf.band is not None:
            first, count = intf.band
            start = int(rng.integers(0, window_geometry(desc)[1]))
            wave = ofdm_rows(rng, desc, first, count, intf.scs_ratio, start)
        else:
            wave = (rng.normal(size=shape[1:]) + 1j * rng.normal(size=shape[1:])) / math.sqrt(2)
            if intf.comb:
                wave = wave * ((np.arange(row) % 2) == 1)[None, :] * math.sqrt(2)
        total += amp * steer[:, None, None] * wave[None, :, :]
    if sig.copy_stream >= 0:
        total[sig.copy_stream + 1] = total[sig.copy_stream]
    guard = np.ones(row, dtype=bool)
    guard[sequence] = False
    return total, guard


def case_interferers(rng, desc, case, level, spacing_hz, scs_ratio=1):
    """Interferers of one disturbance case, level (low, high) dB above the strongest preamble.

    Case a is a wideband rank-one interferer, b own-cell OFDM on the two
    resource blocks either side of the row, c the preamble of a root outside
    the root list and d OFDM on the interior resource blocks only.
    """
    row = desc.row_beats * 4
    block = 12 * scs_ratio
    strength = float(rng.uniform(*level))
    if case == "a":
        return [Interferer(strength)]
    if case == "b":
        return [Interferer(strength, band=(-2 * block, 2 * block), scs_ratio=scs_ratio),
                Interferer(float(rng.uniform(*level)), band=(row, 2 * block), scs_ratio=scs_ratio)]
    if case == "c":
        root = int(rng.choice([u for u in range(1, desc.length) if u not in desc.roots]))
        return [Interferer(strength, root=root, delay=float(rng.uniform(0, desc.length)),
                           freq_error=frequency_error(rng, spacing_hz))]
    if case == "d":
        blocks = row // block
        edge = blocks // 4
        return [Interferer(strength, band=(block * edge, block * (blocks - 2 * edge)),
                           scs_ratio=scs_ratio)]
    raise ValueError(f"unknown case {case}")


def similar_steering(rng, n, similarity):
    """Spatial signatures of a strong and a weak user, correlated by about similarity."""
    strong = (rng.normal(size=n) + 1j * rng.normal(size=n)) / math.sqrt(2)
    other = (rng.normal(size=n) + 1j * rng.normal(size=n)) / math.sqrt(2)
    return strong, similarity * strong + math.sqrt(1 - similarity ** 2) * other


def quantize(rng, desc, full, guard, sig):
    """Block floating point per resource block, as a fronthaul decompressor emits."""
    n, symbols, row = full.shape
    bits = sig.mantissa_bits
    top = (1 << (bits - 1)) - 1
    mant = np.zeros((n, symbols, row, 2), dtype=np.int64)
    exps = np.zeros((n, symbols, row // 12), dtype=np.int64)
    parts = np.stack([full.real, full.imag], axis=-1)
    for rb in range(row // 12):
        block = parts[:, :, 12 * rb:12 * rb + 12, :]
        peak = np.abs(block).max(axis=(2, 3))
        e = np.zeros((n, symbols), dtype=np.int64)
        for level in range(15, -1, -1):
            fits = np.round(peak / 2.0 ** level) <= top
            e = np.where(fits, level, e)
        e = np.where(np.round(peak / 2.0 ** 15) > top, 15, e)
        exps[:, :, rb] = e
        scaled = np.round(block / (2.0 ** e)[:, :, None, None])
        mant[:, :, 12 * rb:12 * rb + 12, :] = np.clip(scaled, -top - 1, top).astype(np.int64)
    if sig.guard in ("full", "full15"):
        value = 32767 if sig.guard == "full" else 16383
        low = -32768 if sig.guard == "full" else -16384
        pattern = rng.integers(0, 2, size=(n, symbols, row, 2))
        fullscale = np.where(pattern == 1, value, low)
        mant[:, :, guard, :] = fullscale[:, :, guard, :]
    return mant, exps


def pack_rows(desc, mant, exps):
    """Beats of every row from mantissas (streams, symbols, row, 2) and RB exponents."""
    rows = {}
    for a in range(desc.streams):
        for s in range(desc.symbols):
            beats = []
            for b in range(desc.row_beats):
                data = 0
                for j in range(4):
                    i_part = int(mant[a, s, 4 * b + j, 0]) & 0xFFFF
                    q_part = int(mant[a, s, 4 * b + j, 1]) & 0xFFFF
                    data |= (i_part | (q_part << 16)) << (32 * j)
                beats.append((data, int(exps[a, s, b // 3])))
            rows[(a, s)] = beats
    return rows


def make_rows(rng, desc, sig):
    """Beats of every row: rows[(stream, symbol)] = [(data, exponent), ...]."""
    full, guard = synthesize(rng, desc, sig)
    mant, exps = quantize(rng, desc, full, guard, sig)
    return pack_rows(desc, mant, exps)


# ----------------------------------------------------------------------------
# Scenario: host script, source script, model and expected reports
# ----------------------------------------------------------------------------


@dataclass
class Occasion:
    name: str
    desc: lm.Descriptor
    rows: dict
    entry: object = None
    signal: Signal = None


class Scenario:
    def __init__(self, name, num_streams, seed):
        self.name = name
        self.num_streams = num_streams
        self.rng = np.random.default_rng(seed)
        self.seed = seed
        self.host = []
        self.source = []
        self.sections = [[]]
        self.keys = 0
        self.ring_base = 0x8000_0000
        self.ring_size = 1024
        self.alternatives = {}
        self.enable = 0
        self.outputs = {}
        self.ctx = 0
        self.multi = False
        self.unordered = set()
        self.deferred_resets = set()
        self.new_block()

    def new_block(self):
        """Model state after rst_ni: every enable and staging slot at its reset value."""
        self.block = lm.Block(self.num_streams)
        self.block.global_enable = 0
        for state in self.block.contexts:
            state.enable = 0
        self.roots_written = [[False] * 64 for _ in range(lm.NUM_CONTEXTS)]

    # current context

    @property
    def ring(self):
        return self.block.contexts[self.ctx].ring

    @property
    def root_written(self):
        return self.roots_written[self.ctx]

    @root_written.setter
    def root_written(self, value):
        self.roots_written[self.ctx] = value

    def use(self, ctx):
        """Direct the register accesses, pushes and beats that follow to context ctx."""
        self.ctx = ctx
        if ctx:
            self.multi = True

    # host helpers

    def address(self, offset, ctx=None):
        return lm.page_address(self.ctx if ctx is None else ctx, offset)

    def global_address(self, offset):
        return lm.page_address(None, offset)

    def write(self, addr, data, error=False, ctx=None):
        """Write to a register of a context page, the current context by default."""
        ctx = self.ctx if ctx is None else ctx
        if addr == REG_CTRL and not error:
            self.block.contexts[ctx].enable = data & 1
        self.write_raw(self.address(addr, ctx), data, error)

    def write_global(self, addr, data, error=False):
        if addr == GLOBAL_CTRL and not error:
            self.block.global_enable = data & 1
        self.write_raw(self.global_address(addr), data, error)

    def write_raw(self, addr, data, error=False):
        self.host.append(f"{'WE' if error else 'W'} {addr:04x} {data & 0xFFFFFFFF:08x}")

    def write_strobed(self, addr, data, strobe, ctx=None):
        self.host.append(f"WS {self.address(addr, ctx):04x} {data & 0xFFFFFFFF:08x} {strobe:x}")

    def read(self, addr, data, mask=0xFFFFFFFF, ctx=None):
        self.read_raw(self.address(addr, ctx), data, mask)

    def read_global(self, addr, data, mask=0xFFFFFFFF):
        self.read_raw(self.global_address(addr), data, mask)

    def read_raw(self, addr, data, mask=0xFFFFFFFF):
        self.host.append(f"R {addr:04x} {data & mask:08x} {mask:08x}")

    def read_error(self, addr, ctx=None):
        self.host.append(f"RE {self.address(addr, ctx):04x}")

    def read_error_raw(self, addr):
        self.host.append(f"RE {addr:04x}")

    def poll(self, addr, data, mask, ctx=None):
        self.host.append(f"POLL {self.address(addr, ctx):04x} {data:08x} {mask:08x}")

    def poll_global(self, addr, data, mask):
        self.host.append(f"POLL {self.global_address(addr):04x} {data:08x} {mask:08x}")

    def wait(self, cycles):
        self.host.append(f"WAIT {cycles}")

    def ring_arg(self, ctx=None):
        """Context argument of a ring command, left out for context 0 of a one-context case."""
        ctx = self.ctx if ctx is None else ctx
        return f" {ctx}" if self.multi else ""

    def write_ring(self, addr, data, ctx=None):
        """Ring register or CTRL write with the PSLVERR the ring model expects."""
        ctx = self.ctx if ctx is None else ctx
        ring = self.block.contexts[ctx].ring
        if addr == REG_CTRL:
            ring.set_enable((data >> 1) & 1)
            error = False
        elif addr == REG_RING_SIZE:
            error = ring.write_size(data)
        else:
            error = ring.write_base(addr == REG_RING_BASE_HI, data)
        self.write(addr, data, error, ctx)

    def comment(self, text):
        self.host.append(f"# {text}")

    def write_quota(self, ctx, value):
        """QUOTA write in the global page with the PSLVERR of the sum rule."""
        error = self.block.write_quota(ctx, value)
        self.write_raw(lm.quota_address(ctx), value, error)
        return error

    def single_context(self):
        """Give context 0 the whole queue, so a one-context case runs as without contexts."""
        if self.block.quotas[0] == lm.QUEUE_DEPTH:
            return
        for ctx in range(1, lm.NUM_CONTEXTS):
            self.write_quota(ctx, 0)
        assert not self.write_quota(0, lm.QUEUE_DEPTH)

    def identify(self):
        self.read_global(GLOBAL_ID, ID_VALUE)
        self.read_global(GLOBAL_CAPS, caps_value(self.num_streams))

    def global_setup(self):
        """Identify the block, share the queue and set the global CTRL.ENABLE."""
        self.identify()
        if not self.multi:
            self.single_context()
        if not self.block.global_enable:
            self.write_global(GLOBAL_CTRL, 1)

    def setup(self, ring_base=0x8000_0000, ring_size=1024, irq_enable=0xFF):
        self.ring_base = ring_base
        self.ring_size = ring_size
        self.global_setup()
        self.setup_ring(ring_base, ring_size, irq_enable)
        self.enable = 1

    def setup_ring(self, ring_base, ring_size, irq_enable=0xFF, ctx=None):
        """Ring, interrupt enable and CTRL of one context page."""
        ctx = self.ctx if ctx is None else ctx
        self.host.append(f"RING {ring_base:010x} {ring_size}{self.ring_arg(ctx)}")
        self.write_ring(REG_RING_BASE_LO, ring_base & 0xFFFFFFF0, ctx)
        self.write_ring(REG_RING_BASE_HI, ring_base >> 32, ctx)
        self.write_ring(REG_RING_SIZE, ring_size, ctx)
        self.write(REG_RING_CONS, 0, ctx=ctx)
        self.write(REG_IRQ_ENABLE, irq_enable, ctx=ctx)
        self.write_ring(REG_CTRL, 3, ctx)
        assert self.block.contexts[ctx].ring.enable, "ring setup refused"
        self.read(REG_CTRL, 3, ctx=ctx)
        self.read(REG_RING_PROD, 0, ctx=ctx)
        self.host.append(f"RINGGO{self.ring_arg(ctx)}")

    # descriptors

    def descriptor(self, **kw):
        if kw.pop("full_streams", False):
            kw["streams_log2"] = self.num_streams.bit_length() - 1
        desc = lm.Descriptor(**kw)
        return desc

    def write_descriptor(self, desc, roots_field=None, write_roots=True):
        """Descriptor, CFG, TIMEOUT and root writes of a push, up to the command."""
        d0, d1, d2, d3 = desc.registers()
        if roots_field is not None:
            d1 = (d1 & ~0x7F) | roots_field
        self.write(REG_DESC0, d0)
        self.write(REG_DESC0 + 4, d1)
        self.write(REG_DESC0 + 8, d2)
        self.write(REG_DESC0 + 12, d3)
        self.write(REG_CFG, desc.bypass)
        self.write(REG_TIMEOUT, desc.timeout)
        if write_roots:
            for i, u in enumerate(desc.roots):
                bad = u == 0 or u > 838
                self.write(REG_ROOT + 4 * i, u, error=bad)
                if not bad:
                    self.root_written[i] = True

    def push(self, name, desc, signal=None, rows=None, expect_reason=None,
             roots_field=None, write_roots=True):
        self.write_descriptor(desc, roots_field, write_roots)
        self.write(REG_CMD, CMD_PUSH)
        reason, entry = self.block.push(desc, self.root_written, roots_field, self.ctx)
        if expect_reason is not None:
            assert reason == expect_reason, (name, reason, expect_reason)
        result = (1 if reason == 0 else 0) | (reason << 4) | ((desc.tag & 0xFF) << 8)
        # the push result is visible from the second cycle after the push write
        self.wait(1)
        self.read(REG_PUSH_RESULT, result, 0xFFFF)
        self.block.push_result_seen(self.ctx)
        if reason == 0:
            self.root_written = [False] * 64
            if rows is None and desc.ports_log2:
                from dv.stim import beams
                rows = beams.make_port_rows(self.rng, desc, signal)
            elif rows is None:
                rows = make_rows(self.rng, desc, signal or Signal())
            self.sync()
        return Occasion(name, desc, rows, entry, signal)

    def sync(self):
        """Hold the source at this point until the host has reached it."""
        key = self.keys
        self.keys += 1
        self.host.append(f"SIGNAL {key}")
        self.source.append(f"H {key}")

    # weight sets

    def weight_write(self, addr, data, strobe=0xF):
        """Weight register write with the PSLVERR the model expects."""
        error = self.block.weight_write(addr, data, strobe, self.ctx)
        if strobe == 0xF:
            self.write(addr, data, error)
        else:
            assert not error, "a refused write with strobes has no host command"
            self.write_strobed(addr, data, strobe)
        return error

    def weight_read(self, addr):
        """Weight register read checked against the model."""
        value = self.block.weight_read(addr, self.ctx)
        self.read(addr, value)
        return value

    def write_weights(self, wset, weights, ports=lm.MAX_PORTS, ready=True):
        """Write W[b][p] (I, Q) of ports 0 to ports-1 of a set, then declare it ready.

        Beams that weights does not hold are written as zero.
        """
        self.weight_write(REG_WADDR, wset << 10)
        for p in range(ports):
            for b in range(self.num_streams):
                weight = weights[b][p] if b < len(weights) else (0, 0)
                self.weight_write(REG_WDATA, lm.weight_word(weight))
        if ready:
            self.weight_write(REG_WCMD, 1 << wset)

    # stream

    def tuser(self, stream, symbol, tag, exponent, ctx=None):
        ctx = self.ctx if ctx is None else ctx
        return stream | (symbol << 4) | ((tag & 0xFF) << 8) | (exponent << 16) | (ctx << 22)

    def beats_of(self, occ, order="natural"):
        desc = occ.desc
        ctx = occ.entry.ctx if occ.entry is not None else self.ctx
        if desc.ports_log2:
            from dv.stim import beams
            out = beams.port_beats(desc, beams.row_order(self.rng, occ.rows, order))
            if ctx:
                out = [[data, tuser | (ctx << 22), last] for data, tuser, last in out]
            return out
        keys = [(a, s) for s in range(desc.symbols) for a in range(desc.streams)]
        if order == "random":
            keys = [keys[i] for i in self.rng.permutation(len(keys))]
        out = []
        for a, s in keys:
            for data, e in occ.rows[(a, s)]:
                out.append([data, self.tuser(a, s, desc.tag, e, ctx), 0])
        out[-1][2] = 1
        return out

    def send(self, beats, gap_max=3, mark=None):
        """Queue beats on the source and feed them to the model."""
        for data, tuser, last in beats:
            gap = int(self.rng.integers(0, gap_max + 1)) if gap_max and self.rng.random() < 0.3 else 0
            width = 6 if self.multi else 5
            self.source.append(f"B {gap} {tuser:0{width}x} {last} {data:032x}")
            self.block.beat(data, tuser, last)
        if mark is not None:
            self.source.append(f"M {mark}")

    def send_occasion(self, occ, order="random", gap_max=3):
        self.send(self.beats_of(occ, order), gap_max)

    def source_gap(self, cycles):
        self.source.append(f"G {cycles}")
        self.block.gap(cycles)

    def source_mark(self, key):
        self.source.append(f"M {key}")

    def wait_source(self, key):
        self.host.append(f"WAITSRC {key}")

    def wait_reports(self, count, ctx=None):
        """Wait for count reports of the section, or of a context's own section."""
        if ctx is None:
            self.host.append(f"WAITREP {count}")
        else:
            self.host.append(f"WAITREP {count} {ctx}")
        self.block.mark_reported(count, ctx)

    def abort(self, tag, expect_hit=True, ordered=False):
        self.write(REG_CMD, CMD_ABORT | ((tag & 0xFF) << 8))
        target = self.block.abort(tag, self.ctx, ordered)
        assert (target is not None) == expect_hit, (tag, expect_hit)
        self.sync()
        return target

    def context_reset(self, ctx=None, may_commit=0, command=CMD_RESET, deferred=False):
        """CMD.RESET of a context; the testbench closes the context's section first.

        With deferred set the testbench waits for RESETTING to fall only at
        context_reset_done, so a hold on the bus can be released in between.
        """
        ctx = self.ctx if ctx is None else ctx
        self.multi = True
        if deferred:
            self.deferred_resets.add(ctx)
            self.host.append(f"CTXRESET {ctx} DEFER")
        else:
            self.host.append(f"CTXRESET {ctx}")
        self.write(REG_CMD, command, ctx=ctx)
        self.block.context_reset(ctx, may_commit)
        self.roots_written[ctx] = [False] * 64
        if command & CMD_PUSH:
            self.block.push_result_seen(ctx)

    def context_reset_done(self, ctx=None):
        """Poll RESETTING low; the access after it sees the reset state."""
        ctx = self.ctx if ctx is None else ctx
        if ctx in self.deferred_resets:
            self.deferred_resets.discard(ctx)
            self.host.append(f"CTXWAIT {ctx}")
        else:
            self.poll(REG_STATUS, 0, STATUS_RESETTING, ctx=ctx)
        self.block.context_reset_done(ctx)

    # expected reports

    def expected_lines(self):
        lines = []
        count = 0
        for section, (block, alternatives) in enumerate(self.sections_done()):
            lines.append(f"S {section}")
            for kind, item in block.timeline():
                if kind == "reset":
                    lines.append(f"T {item}")
                    continue
                entry = item
                if entry.ended:
                    continue
                records = None
                if entry.result is not None:
                    records = lm.report_records(entry.result, entry.desc.tag, entry.seq)
                assert records is not None, f"entry {entry.seq} has no result"
                packet = entry.last_packet if entry.result.status == lm.STATUS_OK else -1
                extra = ""
                if self.multi:
                    order = entry.order
                    if order is None or entry.floating or entry.ctx in self.unordered:
                        order = -1
                    extra = f" {entry.ctx} {order}"
                alt = alternatives.get(id(entry))
                if alt is None:
                    lines.append(f"E {len(records)} {packet}{extra}")
                    lines.extend(f"{r:032x}" for r in records)
                else:
                    lines.append(f"A {len(records)} {len(alt)} {packet}{extra}")
                    lines.extend(f"{r:032x}" for r in records)
                    lines.extend(f"{r:032x}" for r in alt)
                count += 1
        return lines, count

    def sections_done(self):
        return self.sections[:-1] + [(self.block, self.alternatives)]

    def abort_either(self, occ, tag):
        """Abort racing the report start: the report is aborted or processed."""
        processed = lm.report_records(occ.entry.result, occ.desc.tag, occ.entry.seq)
        self.write(REG_CMD, CMD_ABORT | ((tag & 0xFF) << 8))
        self.block.abort(tag, self.ctx)
        self.alternatives[id(occ.entry)] = processed
        self.sync()

    def reset(self, keep, cycles=20, mode=0, open_beats=0):
        """Reset after the first keep reports of this section were read.

        mode picks the first transfer after reset, and open_beats above zero
        makes the testbench fail unless the reset cuts a packet of which at
        least that many beats were taken. keep may also map every context to
        the count of its reports that may be committed before the reset.
        """
        if isinstance(keep, dict):
            for ctx in range(lm.NUM_CONTEXTS):
                mine = [e for e in self.block.entries if e.ctx == ctx and not e.ended]
                for e in mine[keep.get(ctx, 0):]:
                    e.ended = True
        else:
            for e in self.block.entries[keep:]:
                e.ended = True
        self.sections[-1] = (self.block, self.alternatives)
        self.sections.append(None)
        if open_beats:
            self.host.append(f"RESET {cycles} {mode} {open_beats}")
        elif mode:
            self.host.append(f"RESET {cycles} {mode}")
        else:
            self.host.append(f"RESET {cycles}")
        self.source.append("S")
        self.new_block()
        self.alternatives = {}
        self.deferred_resets = set()

    # output

    def finish(self, outdir, latency_limit=0):
        assert not self.deferred_resets, f"deferred resets never waited for: {self.deferred_resets}"
        lines, count = self.expected_lines()
        if self.multi:
            for ctx in range(lm.NUM_CONTEXTS):
                section = self.block.contexts[ctx].section
                total = len([e for e in self.block.entries if e.ctx == ctx
                             and e.section == section and not e.ended])
                if total:
                    self.wait_reports(total, ctx)
            self.poll_global(GLOBAL_STATUS, STATUS_IDLE, STATUS_IDLE)
        else:
            self.wait_reports(len([e for e in self.block.entries if not e.ended]))
            self.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE)
        self.read(REG_IRQ_STATUS, 0, 0)
        self.host.append(f"END {count} {latency_limit}")
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "host.txt"), "w") as f:
            f.write("\n".join(self.host) + "\n")
        with open(os.path.join(outdir, "beats.txt"), "w") as f:
            f.write("\n".join(self.source + ["X"]) + "\n")
        with open(os.path.join(outdir, "expect.txt"), "w") as f:
            f.write("\n".join(lines + ["X"]) + "\n")
        for name, value in self.outputs.items():
            with open(os.path.join(outdir, name), "w") as f:
                json.dump(value, f, indent=1)
        return count
