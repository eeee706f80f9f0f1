# ============================================================================
# beams.py : planar arrays, beam weights and beam-mode occasions
# ============================================================================

import math
from dataclasses import dataclass, field

import numpy as np

from dv.model import lnt_model as lm
from dv.stim import lnt_stim as st

# ----------------------------------------------------------------------------
# Planar arrays
# ----------------------------------------------------------------------------

# columns (horizontal) x rows (vertical) of the arrays by port count
ARRAY_SHAPES = {64: (8, 8), 32: (8, 4), 16: (4, 4)}


@dataclass
class PlanarArray:
    """Uniform planar array, port p at column p mod columns and row p div columns."""
    columns: int = 8
    rows: int = 8
    spacing: float = 0.5

    @property
    def ports(self):
        return self.columns * self.rows

    def cosines(self, azimuth, elevation):
        """Direction cosines (u, v) of an azimuth and elevation in degrees."""
        az = math.radians(azimuth)
        el = math.radians(elevation)
        return math.cos(el) * math.sin(az), math.sin(el)

    def steering_uv(self, u, v):
        m = np.arange(self.ports) % self.columns
        n = np.arange(self.ports) // self.columns
        return np.exp(2j * math.pi * self.spacing * (m * u + n * v))

    def steering(self, azimuth, elevation):
        """Unit-modulus response of every port to a plane wave."""
        return self.steering_uv(*self.cosines(azimuth, elevation))


def planar_array(ports):
    """Half-wavelength array of 64 (8 x 8), 32 (8 x 4) or 16 (4 x 4) ports."""
    columns, rows = ARRAY_SHAPES[ports]
    return PlanarArray(columns, rows)


def cluster_channel(rng, array, azimuth, elevation, spread=0.0, rays=4):
    """Port gains of a few rays around a centre direction, mean power one per port.

    Each ray leaves at the centre plus a Gaussian offset of spread degrees in
    azimuth and in elevation, with a complex Gaussian gain. Without spread the
    channel is the steering vector of the centre.
    """
    if spread == 0.0 or rays <= 1:
        return array.steering(azimuth, elevation)
    gains = (rng.normal(size=rays) + 1j * rng.normal(size=rays)) / math.sqrt(2 * rays)
    h = np.zeros(array.ports, dtype=complex)
    for g in gains:
        h += g * array.steering(azimuth + spread * rng.normal(), elevation + spread * rng.normal())
    return h / math.sqrt(np.mean(np.abs(h) ** 2))


# ----------------------------------------------------------------------------
# Signals on the ports
# ----------------------------------------------------------------------------


@dataclass
class BeamUser:
    root_entry: int = 0
    shift: int = 0
    delay: float = 0.0
    snr_db: float = 0.0
    azimuth: float = 0.0
    elevation: float = 0.0
    spread: float = 0.0
    rays: int = 4
    freq_error: float = 0.0


@dataclass
class BeamInterferer:
    """Wideband interferer, rank one without angular spread."""
    inr_db: float = 20.0
    azimuth: float = 30.0
    elevation: float = 0.0
    spread: float = 0.0
    rays: int = 4


@dataclass
class BeamSignal:
    """Port signal of one occasion. SNR is per port, INR relative to the strongest user.

    port_gain_db spreads the port gains uniformly over plus and minus that
    value, so that the resource-block exponents differ between ports.
    """
    array: PlanarArray = field(default_factory=lambda: planar_array(64))
    users: list = field(default_factory=list)
    interferers: list = field(default_factory=list)
    noise_rms: float = 2.0 ** 10
    mantissa_bits: int = 16
    port_gain_db: float = 0.0
    guard: str = "random"


def synthesize_ports(rng, desc, sig):
    """True-scale samples (ports, symbols, row) and the guard mask.

    Noise and interferers cover the whole row, so both covariance sources see
    the disturbance, and every user's preamble sits on the sequence
    subcarriers, moved by its frequency error.
    """
    ports = desc.ports
    assert sig.array.ports == ports, (sig.array.ports, ports)
    row = desc.row_beats * 4
    shape = (ports, desc.symbols, row)
    total = sig.noise_rms * (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)

    # users
    for user in sig.users:
        amp = sig.noise_rms * 10.0 ** (user.snr_db / 20.0)
        h = cluster_channel(rng, sig.array, user.azimuth, user.elevation, user.spread, user.rays)
        u = desc.roots[user.root_entry]
        wave = np.tile(st.zc_row(desc, u, st.cyclic_start(desc, u, user.shift), user.delay),
                       (desc.symbols, 1))
        wave = st.frequency_shift(desc, wave, user.freq_error)
        total += amp * h[:, None, None] * wave[None, :, :]

    # interferers
    ref_power = max([10.0 ** (user.snr_db / 10.0) for user in sig.users] or [1.0])
    for intf in sig.interferers:
        amp = sig.noise_rms * math.sqrt(ref_power) * 10.0 ** (intf.inr_db / 20.0)
        h = cluster_channel(rng, sig.array, intf.azimuth, intf.elevation, intf.spread, intf.rays)
        wave = (rng.normal(size=shape[1:]) + 1j * rng.normal(size=shape[1:])) / math.sqrt(2)
        total += amp * h[:, None, None] * wave[None, :, :]

    # port gains
    if sig.port_gain_db:
        gain_db = rng.uniform(-sig.port_gain_db, sig.port_gain_db, ports)
        total *= (10.0 ** (gain_db / 20.0))[:, None, None]
    guard = np.ones(row, dtype=bool)
    guard[desc.kbar:desc.kbar + desc.length] = False
    return total, guard


def pack_port_rows(desc, mant, exps):
    """Beats of every port row from mantissas (ports, symbols, row, 2) and RB exponents."""
    rows = {}
    for p in range(mant.shape[0]):
        for s in range(desc.symbols):
            raw = mant[p, s].astype("<i2").tobytes()
            beats = []
            for b in range(desc.row_beats):
                data = int.from_bytes(raw[16 * b:16 * b + 16], "little")
                beats.append((data, int(exps[p, s, b // 3])))
            rows[(p, s)] = beats
    return rows


def make_port_rows(rng, desc, sig=None):
    """Beats of every port row: rows[(port, symbol)] = [(data, exponent), ...].

    The block-floating-point quantizer of the direct-mode stimulus gives each
    port and resource block its own exponent. Without a signal the ports carry
    noise alone.
    """
    if sig is None:
        sig = BeamSignal(array=planar_array(desc.ports) if desc.ports in ARRAY_SHAPES
                         else PlanarArray(desc.ports, 1))
    full, guard = synthesize_ports(rng, desc, sig)
    mant, exps = st.quantize(rng, desc, full, guard, sig)
    return pack_port_rows(desc, mant, exps)


# ----------------------------------------------------------------------------
# Beams
# ----------------------------------------------------------------------------

# Weights are scaled to a unit-norm beam, |W[b][p]| = 1 / sqrt(P). A plane wave
# from the beam direction then gains sqrt(P) in amplitude and white noise keeps
# its power. A beam part is at most sqrt(2 P) times the largest port part, so a
# beam word ends at most BEAM_RISE[P] exponent steps above the largest TUSER
# exponent of its rows (one step for the 15-bit storage, one for rounding), 6 at
# 64 ports and 21 at most in all, below the limit of 24.
BEAM_RISE = {1 << k: math.ceil(math.log2(math.sqrt(2 << k))) + 2 for k in range(1, 7)}


def grid_shape(count):
    """Horizontal x vertical beams of a grid: 16 as 4 x 4, 4 as 2 x 2, 8 as 4 x 2."""
    vertical = 1 << ((count.bit_length() - 1) // 2)
    return count // vertical, vertical


def dft_beams(array, count, azimuth=0.0, elevation=0.0, oversample=1):
    """Direction cosines (u, v) of a grid of two-dimensional DFT beams around a sector centre.

    The grid steps by 2 / (spacing x 2 x columns x oversample) in u and the
    same with rows in v, the spacing of orthogonal DFT beams at oversample 1.
    """
    across, down = grid_shape(count)
    u0, v0 = array.cosines(azimuth, elevation)
    du = 1.0 / (array.spacing * array.columns * oversample)
    dv = 1.0 / (array.spacing * array.rows * oversample)
    beams = []
    for j in range(down):
        for i in range(across):
            beams.append((u0 + (i - (across - 1) / 2.0) * du, v0 + (j - (down - 1) / 2.0) * dv))
    return beams


def quantize_weight(value):
    """Q1.15 (I, Q) of a complex weight, rounded half away from zero and limited."""
    def part(x):
        return max(-32768, min(32767, lm.round_half_away(32768.0 * x)))
    return part(value.real), part(value.imag)


def beam_weights(array, directions, scale=None):
    """W[b][p] as Q1.15 (I, Q), the conjugate steering vector of each direction.

    scale defaults to the unit-norm beam, 1 / sqrt(P).
    """
    scale = 1.0 / math.sqrt(array.ports) if scale is None else scale
    return [[quantize_weight(scale * np.conj(a)) for a in array.steering_uv(u, v)]
            for u, v in directions]


def sector_weights(array, count, azimuth=0.0, elevation=0.0, oversample=1, scale=None):
    """Weights of count DFT beams around a served sector, indexed [b][p]."""
    return beam_weights(array, dft_beams(array, count, azimuth, elevation, oversample), scale)


def weight_set(weights, num_streams):
    """A full set [NUM_STREAMS][64] padded with zeros, as the registers hold it."""
    out = [[(0, 0)] * lm.MAX_PORTS for _ in range(num_streams)]
    for b, row in enumerate(weights[:num_streams]):
        for p, w in enumerate(row[:lm.MAX_PORTS]):
            out[b][p] = tuple(w)
    return out


# ----------------------------------------------------------------------------
# Row orders
# ----------------------------------------------------------------------------

ROW_ORDERS = ("natural", "random", "weakest", "strongest")


def row_power(beats):
    raw = b"".join(data.to_bytes(16, "little") for data, _ in beats)
    parts = np.frombuffer(raw, dtype="<i2").astype(float).reshape(len(beats), 8)
    scale = 4.0 ** np.array([e for _, e in beats], dtype=float)
    return float((np.sum(parts ** 2, axis=1) * scale).sum())


def row_order(rng, rows, order="natural"):
    """Port rows as [((port, symbol), beats), ...] in arrival order.

    natural sends symbol by symbol in port order, random draws a permutation
    from rng, weakest sends the rows in increasing power and strongest in
    decreasing power.
    """
    keys = sorted(rows, key=lambda key: (key[1], key[0]))
    if order == "random":
        keys = [keys[i] for i in rng.permutation(len(keys))]
    elif order in ("weakest", "strongest"):
        power = {key: row_power(rows[key]) for key in keys}
        keys.sort(key=lambda key: power[key], reverse=order == "strongest")
    elif order != "natural":
        raise ValueError(f"unknown row order {order}")
    return [(key, rows[key]) for key in keys]


def port_tuser(desc, port, symbol, exponent):
    """TUSER of a port beat: port bits 3:0 in [3:0], bits 5:4 in [21:20]."""
    return (port & 0xF) | (symbol << 4) | ((desc.tag & 0xFF) << 8) | (exponent << 16) \
        | ((port >> 4) << 20)


def port_beats(desc, ordered_rows):
    """[data, tuser, last] of every beat of the ordered port rows, TLAST on the last."""
    out = []
    for (port, symbol), beats in ordered_rows:
        for data, e in beats:
            out.append([data, port_tuser(desc, port, symbol, e), 0])
    out[-1][2] = 1
    return out


# ----------------------------------------------------------------------------
# Beam-mode occasions
# ----------------------------------------------------------------------------


def beam_desc(num_streams, tag, ports=64, beams=None, wset=0, **fields):
    """Beam-mode descriptor with the defaults of the top-level scenarios.

    beams defaults to the stream count of the build and groups to SYMBOLS /
    NCOH. Other fields pass to lm.Descriptor, and the threshold defaults to the
    rule of the scenarios.
    """
    beams = num_streams if beams is None else beams
    base = dict(tag=tag, lra=0, kbar=2, symbols=4, ncoh=1, roots=[25], ncs=13, shifts=8,
                preambles=8, window=2, load=64, retry_load=2048, timeout=4096)
    base.update(fields)
    base.setdefault("groups", base["symbols"] // base["ncoh"] if base["ncoh"] else 1)
    desc = lm.Descriptor(streams_log2=beams.bit_length() - 1, ports_log2=ports.bit_length() - 1,
                         wset=wset, **base)
    if "threshold" not in fields:
        terms = max(1, desc.streams * desc.groups)
        ratio = 1.0 + 3.5 / math.sqrt(terms) + 4.0 / terms
        desc.threshold = min(0xFFFF, int(round(ratio * 256)))
    return desc


def beam_occasion(sc, name, desc, signal=None, weights=None, azimuth=0.0, elevation=0.0,
                  write_weights=True, expect_reason=None):
    """Write a weight set, push a beam-mode descriptor and make its port rows.

    weights is indexed [b][p] as (I, Q); by default the DFT beams of the
    descriptor's beam count around the sector centre. The set is written
    through the registers and declared ready unless write_weights is False.
    Returns the Occasion of sc.push, to be sent with sc.send_occasion.
    """
    array = signal.array if signal is not None else (
        planar_array(desc.ports) if desc.ports in ARRAY_SHAPES else PlanarArray(desc.ports, 1))
    if weights is None:
        weights = sector_weights(array, desc.streams, azimuth, elevation)
    if write_weights:
        sc.write_weights(desc.wset, weights, desc.ports)
    if signal is None:
        signal = BeamSignal(array=array)
    return sc.push(name, desc, signal, expect_reason=expect_reason)
