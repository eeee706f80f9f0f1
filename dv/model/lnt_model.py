# ============================================================================
# lnt_model.py : bit-accurate transaction-level model of the receiver
# ============================================================================

import math
from dataclasses import dataclass, field

import numpy as np

LRA_LENGTH = (139, 839)
FFT_SIZE = (256, 1024)
ROW_BEATS = (36, 216)
FREE_BINS = (5, 25)
QUEUE_DEPTH = 16
BANK_WORDS = 432

MAX_PORTS = 64
PORTS_LOG2_MAX = 6
WEIGHT_SETS = 2
SAT_COUNT_MAX = 8191
BEAM_EXP_MAX = 24

STATUS_OK = 0
STATUS_MISSING_DATA = 1
STATUS_ROW_LENGTH = 2
STATUS_ROW_RANGE = 3
STATUS_ROW_DUP = 4
STATUS_ROWS_MISSING = 5
STATUS_OVERRUN = 6
STATUS_TRUNCATED = 7
STATUS_TIMEOUT = 8
STATUS_ABORTED = 9

COV_SEQUENCE = 0
COV_FREE = 1

CS_UNRESTRICTED = 0
CS_TYPE_A = 1
CS_TYPE_B = 2

STATUS_NAMES = ("OK", "MISSING_DATA", "ROW_LENGTH", "ROW_RANGE", "ROW_DUP",
                "ROWS_MISSING", "OVERRUN", "TRUNCATED", "TIMEOUT", "ABORTED")

REJECT_NAMES = ("ACCEPTED", "QUEUE_FULL", "DISABLED", "KBAR", "STREAMS",
                "SYMBOLS", "FIT", "ROOTS", "SHIFTS", "PREAMBLES", "LOAD", "TAG",
                "FREE_COUNT", "CS_SET", "BEAM")

FLAG_INPUT_SAT = 1 << 0
FLAG_BYPASS = 1 << 1
FLAG_RETRY = 1 << 2
FLAG_FALLBACK = 1 << 3
FLAG_ROOTS_SHORT = 1 << 4
FLAG_WHITEN_SAT = 1 << 5

RESTRICTED_NCS_MIN = 15
GHOST_ORDER = (0, -1, 1, -2, 2)

# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------


def rnd(v, n):
    if n == 0:
        return v
    return (v + (1 << (n - 1))) >> n


def rne(v, n):
    if n == 0:
        return v
    return (v + (1 << (n - 1)) - 1 + ((v >> n) & 1)) >> n


def fl(v, n):
    return v >> n


def sat(v, w):
    lo = -(1 << (w - 1))
    hi = (1 << (w - 1)) - 1
    return lo if v < lo else hi if v > hi else v


def bl(v):
    return v.bit_length()


def sbl(v):
    return (v.bit_length() if v >= 0 else (-v - 1).bit_length()) + 1


def rnd_np(v, n):
    n = np.asarray(n, dtype=np.int64)
    half = np.left_shift(np.int64(1), n) >> 1
    return np.right_shift(v + half, n)


def rne_np(v, n):
    n = np.asarray(n, dtype=np.int64)
    half = np.left_shift(np.int64(1), n) >> 1
    odd = np.right_shift(v, n) & 1
    return np.where(n == 0, v, np.right_shift(v + half - 1 + odd, n))


def sat_np(v, w):
    return np.clip(v, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def sbl_np(v):
    mag = np.where(v >= 0, v, -v - 1).astype(np.int64)
    bits = np.zeros(mag.shape, dtype=np.int64)
    work = mag.copy()
    for shift in (32, 16, 8, 4, 2, 1):
        big = work >= (np.int64(1) << shift)
        bits = bits + np.where(big, shift, 0)
        work = np.where(big, work >> shift, work)
    bits = bits + (work > 0)
    return bits + 1


def round_half_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


# ----------------------------------------------------------------------------
# Descriptor
# ----------------------------------------------------------------------------


@dataclass
class Descriptor:
    tag: int = 0
    lra: int = 0
    kbar: int = 0
    streams_log2: int = 0
    symbols: int = 1
    ncoh: int = 1
    groups: int = 1
    roots: list = field(default_factory=lambda: [1])
    ncs: int = 0
    shifts: int = 1
    preambles: int = 1
    threshold: int = 0
    window: int = 0
    load: int = 0
    retry_load: int = 0
    bypass: int = 0
    timeout: int = 0
    cov_src: int = COV_SEQUENCE
    cs_set: int = CS_UNRESTRICTED
    ports_log2: int = 0
    wset: int = 0

    @property
    def length(self):
        return LRA_LENGTH[self.lra]

    @property
    def nfft(self):
        return FFT_SIZE[self.lra]

    @property
    def row_beats(self):
        return ROW_BEATS[self.lra]

    @property
    def free_bins(self):
        return FREE_BINS[self.lra]

    @property
    def streams(self):
        return 1 << self.streams_log2

    @property
    def ncs_eff(self):
        return self.length if self.ncs == 0 else self.ncs

    @property
    def beam_mode(self):
        return self.ports_log2 != 0

    @property
    def ports(self):
        """Antenna ports of a beam-mode occasion, zero in direct mode."""
        return 1 << self.ports_log2 if self.ports_log2 else 0

    @property
    def row_count(self):
        """Rows of the packet: SYMBOLS x P in beam mode, SYMBOLS x streams otherwise."""
        return self.symbols * (self.ports if self.beam_mode else self.streams)

    def registers(self):
        desc0 = (self.tag & 0xFF) | (self.lra << 8) | (self.kbar << 9) \
            | (self.streams_log2 << 14) | (self.symbols << 17) \
            | (self.ncoh << 21) | (self.groups << 25) | ((self.cov_src & 1) << 29) \
            | ((self.cs_set & 3) << 30)
        desc1 = (len(self.roots) & 0x7F) | (self.ncs << 7) \
            | (self.shifts << 17) | (self.preambles << 24)
        desc2 = self.threshold | (self.window << 16) | ((self.ports_log2 & 7) << 20) \
            | ((self.wset & 1) << 23)
        desc3 = self.load | (self.retry_load << 16)
        return desc0, desc1, desc2, desc3


def push_check(desc, num_streams, queued, enable, root_written=None,
               roots_field=None, queued_tags=(), weight_ready=(0, 0),
               quota=QUEUE_DEPTH, context_count=0):
    """Return the reject reason of a push, 0 when it is accepted.

    queued counts the accepted descriptors of every context whose reports are
    not yet committed, context_count those of the pushing context, and
    queued_tags holds the tags of the pushing context alone. A report
    committed in the cycle of the push is already left out of all three.
    enable is the global and context CTRL.ENABLE with the context not
    resetting. weight_ready holds WSTATUS.READY0 and READY1 of the context.
    """
    nroots = len(desc.roots) if roots_field is None else roots_field
    length = LRA_LENGTH[desc.lra]
    if queued >= QUEUE_DEPTH or context_count >= quota:
        return 1
    if not enable:
        return 2
    if desc.kbar > (5 if desc.lra == 0 else 25):
        return 3
    if (1 << desc.streams_log2) > num_streams:
        return 4
    if desc.symbols == 0 or desc.symbols > 12 or desc.ncoh == 0 \
            or desc.ncoh * desc.groups != desc.symbols:
        return 5
    rows = desc.symbols * (1 << desc.streams_log2)
    if -(-rows // num_streams) * ROW_BEATS[desc.lra] > BANK_WORDS:
        return 6
    if nroots == 0 or nroots > 64:
        return 7
    for i in range(nroots):
        if root_written is not None and not root_written[i]:
            return 7
        if i < len(desc.roots) and desc.roots[i] >= length:
            return 7
    unrestricted = desc.cs_set == CS_UNRESTRICTED
    ncs_eff = length if desc.ncs == 0 else desc.ncs
    if unrestricted and (desc.shifts == 0 or desc.ncs > length
                         or desc.shifts * ncs_eff > length):
        return 8
    if desc.preambles == 0 or desc.preambles > 64 \
            or (unrestricted and desc.preambles > nroots * desc.shifts):
        return 9
    if desc.load > 16384 or desc.load + desc.retry_load > 16384:
        return 10
    if (desc.tag & 0xFF) in queued_tags:
        return 11
    if desc.cov_src == COV_FREE \
            and FREE_BINS[desc.lra] * desc.symbols < 2 * (1 << desc.streams_log2):
        return 12
    if desc.cs_set == 3:
        return 13
    if desc.cs_set in (CS_TYPE_A, CS_TYPE_B) \
            and (desc.lra == 0 or desc.ncs < RESTRICTED_NCS_MIN or desc.ncs > 839
                 or desc.ncoh > 1):
        return 13
    if desc.ports_log2 != 0 and (desc.ports_log2 > PORTS_LOG2_MAX
                                 or desc.ports_log2 < desc.streams_log2
                                 or not weight_ready[desc.wset & 1]):
        return 14
    return 0


# ----------------------------------------------------------------------------
# Restricted cyclic-shift sets
# ----------------------------------------------------------------------------


def shift_distance(u, length=839):
    """Shift distance du and sign s of root u."""
    q = pow(u, -1, length)
    if 2 * q < length:
        return q, 1
    return length - q, -1


def shift_plan(du, ncs, cs_set, length=839):
    """Cyclic shift starts C_v of one root in a restricted set, ascending."""
    big = length
    n_shift = n_group = nb = nbb = nbbb = d_start = db_start = dbb_start = 0
    if cs_set == CS_TYPE_A:
        if ncs <= du and 3 * du < big:
            n_shift = du // ncs
            d_start = 2 * du + n_shift * ncs
            n_group = big // d_start
            nb = max((big - 2 * du - n_group * d_start) // ncs, 0)
        elif 3 * du >= big and 2 * du <= big - ncs:
            n_shift = (big - 2 * du) // ncs
            d_start = big - 2 * du + n_shift * ncs
            n_group = du // d_start
            nb = min(max((du - n_group * d_start) // ncs, 0), n_shift)
    elif cs_set == CS_TYPE_B:
        if ncs <= du and 5 * du < big:
            n_shift = du // ncs
            d_start = 4 * du + n_shift * ncs
            n_group = big // d_start
            nb = max((big - 4 * du - n_group * d_start) // ncs, 0)
        elif 5 * du >= big and 4 * du <= big - ncs:
            n_shift = (big - 4 * du) // ncs
            d_start = big - 4 * du + n_shift * ncs
            n_group = du // d_start
            nb = min(max((du - n_group * d_start) // ncs, 0), n_shift)
        elif 4 * du >= big + ncs and 7 * du < 2 * big:
            n_shift = (4 * du - big) // ncs
            d_start = 4 * du - big + n_shift * ncs
            n_group = du // d_start
            nb = max((big - 3 * du - n_group * d_start) // ncs, 0)
            nbb = min(du - n_group * d_start, 4 * du - big - nb * ncs) // ncs
            nbbb = ((1 - min(1, nb)) * (du - n_group * d_start)
                    + min(1, nb) * (4 * du - big - nb * ncs)) // ncs - nbb
            db_start = big - 3 * du + n_group * d_start + nb * ncs
            dbb_start = big - 2 * du + n_group * d_start + nbb * ncs
        elif 7 * du >= 2 * big and 3 * du <= big - ncs:
            n_shift = (big - 3 * du) // ncs
            d_start = big - 3 * du + n_shift * ncs
            n_group = du // d_start
            nb = max((4 * du - big - n_group * d_start) // ncs, 0)
            nbb = min(du - n_group * d_start, big - 3 * du - nb * ncs) // ncs
            db_start = du + n_group * d_start + nb * ncs
        elif 3 * du >= big + ncs and 5 * du < 2 * big:
            n_shift = (3 * du - big) // ncs
            d_start = 3 * du - big + n_shift * ncs
            n_group = du // d_start
            nb = max((big - 2 * du - n_group * d_start) // ncs, 0)
        elif 5 * du >= 2 * big and 2 * du <= big - ncs:
            n_shift = (big - 2 * du) // ncs
            d_start = 2 * (big - 2 * du) + n_shift * ncs
            n_group = (big - du) // d_start
            nb = max((3 * du - big - n_group * d_start) // ncs, 0)
    w = n_shift * n_group + nb
    starts = [d_start * (v // n_shift) + (v % n_shift) * ncs for v in range(w)]
    starts += [db_start + v * ncs for v in range(nbb)]
    starts += [dbb_start + v * ncs for v in range(nbbb)]
    return starts


def ghost_terms(cs_set):
    """Term offsets K of a restricted set, ascending."""
    return (-2, -1, 0, 1, 2) if cs_set == CS_TYPE_B else (-1, 0, 1)


def ghost_offsets(du, cs_set, nfft=1024, length=839):
    """(k, g_k) for k in K ascending, g_k = round(k du N / L)."""
    # k du N / L never ends in one half, so rounding half up is exact
    return [(k, (2 * k * du * nfft + length) // (2 * length)) for k in ghost_terms(cs_set)]


@dataclass
class WalkedRoot:
    r: int
    u: int
    du: int
    s: int
    starts: list
    base: int

    @property
    def zones(self):
        return len(self.starts)


def root_walk(desc):
    """Walked roots in list order with the preambles searched and the short flag."""
    walked = []
    base = 0
    for r, u in enumerate(desc.roots):
        du, sign = shift_distance(u, desc.length)
        starts = shift_plan(du, desc.ncs, desc.cs_set, desc.length)
        walked.append(WalkedRoot(r, u, du, sign, starts, base))
        base += len(starts)
        if base >= desc.preambles:
            break
    return walked, min(desc.preambles, base), int(base < desc.preambles)


# ----------------------------------------------------------------------------
# Processing time
# ----------------------------------------------------------------------------

CHOL_CYCLES = {1: 32, 2: 66, 4: 147, 8: 332, 16: 1113}
TRANSFORM_LATENCY = {256: 129, 1024: 469}


def row_beats_used(desc):
    """Beats of a row that hold sequence subcarriers."""
    return (desc.kbar + desc.length - 1) // 4 - desc.kbar // 4 + 1


def root_prep_cycles(u, length):
    """Inverse search of the generator, four candidates a cycle, and the shift plan."""
    return -(-pow(u, -1, length) // 4) + 64


def unrestricted_scan_cycles(desc):
    """Peak, noise and threshold passes of one root of the unrestricted set."""
    return 5 * desc.nfft // 4 + -(-desc.window // 2) + min(desc.shifts, desc.preambles) + 27


def restricted_scan_cycles(desc, zones):
    terms = len(ghost_terms(desc.cs_set))
    zone_bins = -(-desc.ncs * desc.nfft // desc.length) + 1
    return desc.nfft // 4 + zones * (terms * (-(-zone_bins // 4) + 2) + 10) + 60


def restricted_walk_cycles(desc, feed):
    """Cycles from the correlator start to the end of the last scan of the walk."""
    latency = TRANSFORM_LATENCY[desc.nfft]
    walked, _, _ = root_walk(desc)
    fed = 0
    profiles = []
    scans = []
    exposed = True
    for root in walked:
        # a root after a correlated root is prepared while that root is fed
        if exposed:
            fed += root_prep_cycles(root.u, desc.length)
        else:
            fed = max(fed, profiles[-1] - latency)
        exposed = not root.starts
        if exposed:
            continue

        fed += feed
        ready = fed + latency
        if profiles:
            ready = max(ready, profiles[-1] + feed)

        # the profile bank of the root two back must have been scanned
        if len(scans) >= 2:
            ready = max(ready, scans[-2] + feed)
        profiles.append(ready)
        scans.append(max([ready] + scans[-1:]) + restricted_scan_cycles(desc, root.zones))
    return max(scans[-1:] + [fed])


def phase_times(desc, num_streams, lanes, attempts=1, records=None):
    """Phase times in cycles of an occasion that finds every unit free."""
    n = desc.streams
    half = num_streams // 2
    vectors = desc.symbols * (desc.free_bins if desc.cov_src == COV_FREE else desc.length)
    batches = -(-desc.groups * row_beats_used(desc) // half)
    compute = n * (n + 1) + half + 4
    load = half * (max(desc.ncoh + 6, 2 * desc.ncoh) + 2) // 2
    feed = desc.groups * -(-n // lanes) * desc.nfft // 4
    times = dict(
        end=12,
        covariance=-(-vectors // 2) * max(n + 1, 3) + n * (n + 1) // 2 + n + 24,
        cholesky=attempts * CHOL_CYCLES[n] + n * (n + 1) // 2,
        whitening=(batches + 1) * max(compute, load) + half + 28,
    )
    if desc.cs_set == CS_UNRESTRICTED:
        scan = unrestricted_scan_cycles(desc)
        times["correlation"] = feed + (len(desc.roots) - 1) * max(feed, scan) + 250
        times["transform"] = TRANSFORM_LATENCY[desc.nfft]
        times["scan"] = scan
        if records is None:
            records = 1 + desc.preambles
    else:
        if records is None:
            records = 1 + root_walk(desc)[1]
        times["correlation"] = restricted_walk_cycles(desc, feed)
    times["report"] = 4 * records + 48
    return times


def time_estimate(desc, num_streams, lanes, attempts=1, records=None):
    """Cycles from the last beat to the report of an occasion that finds every unit free."""
    return sum(phase_times(desc, num_streams, lanes, attempts, records).values())


# ----------------------------------------------------------------------------
# Storage format
# ----------------------------------------------------------------------------


def beat_samples(data):
    """Eight signed 16-bit parts of a beat, I0 Q0 I1 Q1 ..."""
    parts = []
    for j in range(8):
        v = (data >> (16 * j)) & 0xFFFF
        parts.append(v - 0x10000 if v & 0x8000 else v)
    return parts


def sequence_lanes(desc, beat):
    """Which of the four subcarriers of a row beat hold the sequence."""
    return [desc.kbar <= 4 * beat + j < desc.kbar + desc.length for j in range(4)]


def fit_lanes(desc, beat):
    """Subcarriers of a row beat in the fit set of section 2.2."""
    if desc.cov_src == COV_FREE:
        return [True] * 4
    return sequence_lanes(desc, beat)


def store_beat(data, exponent, fit=(True, True, True, True)):
    """Section 2.2: the lanes of the fit set decide the one-bit renormalization."""
    parts = beat_samples(data)
    saturated = exponent == 15 and any(p in (-32768, 32767) for p in parts)
    checked = [p for j in range(4) if fit[j] for p in parts[2 * j:2 * j + 2]]
    if all(-16384 <= p <= 16383 for p in checked):
        return [sat(p, 15) for p in parts], exponent, saturated
    return [sat(rnd(p, 1), 15) for p in parts], exponent + 1, saturated


# ----------------------------------------------------------------------------
# Beam accumulation
# ----------------------------------------------------------------------------


def weight_parts(word):
    """Signed (I, Q) of a 32-bit weight word, Q1.15."""
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    return (re - 0x10000 if re & 0x8000 else re), (im - 0x10000 if im & 0x8000 else im)


def weight_word(weight):
    """32-bit WDATA word of a weight (I, Q)."""
    return (weight[0] & 0xFFFF) | ((weight[1] & 0xFFFF) << 16)


def beam_product(sample, weight):
    """Section 2.5: W x x rounded half to even at 15 bits.

    I lies in [-65535, 65535] and Q in [-65534, 65536].
    """
    xr, xi = sample
    wr, wi = weight
    return rne(wr * xr - wi * xi, 15), rne(wr * xi + wi * xr, 15)


def beam_accumulate_word(stored, stored_exp, first, samples, tuser_exp, weight,
                         fit_mask=(True, True, True, True)):
    """One beam word after one port beat; returns (eight mantissas, word exponent).

    stored and stored_exp are the buffer word before the beat and are not read
    when first is set. samples are the eight signed parts of the beat (I0 Q0
    I1 Q1 ...), weight is W[b][p] as (I, Q) and fit_mask names the subcarriers
    of the fit set.
    """
    product = []
    for j in range(4):
        product.extend(beam_product((samples[2 * j], samples[2 * j + 1]), weight))
    if first:
        total, top = product, tuser_exp
    else:
        top = max(stored_exp, tuser_exp)
        total = [rne(s, top - stored_exp) + rne(p, top - tuser_exp)
                 for s, p in zip(stored, product)]
    fit = [total[2 * j + k] for j in range(4) if fit_mask[j] for k in range(2)]
    h = max([0] + [sbl(v) - 15 for v in fit])
    return [sat(rne(v, h), 15) for v in total], top + h


def _sbl_small(v):
    """sbl of int64 arrays whose magnitude stays below 2^52."""
    mag = np.where(v >= 0, v, -v - 1)
    return np.frexp(mag.astype(np.float64))[1].astype(np.int64) + 1


def beam_accumulate_row(stored_re, stored_im, stored_exp, first, data, tuser_exp,
                        weight_re, weight_im, fit):
    """Every beam word of one symbol after one port row, vectorized.

    stored_* have shape (beams, beats, 4) and stored_exp (beams, beats); data
    is the beats' 128-bit words, tuser_exp their exponents, weight_* the
    weights W[b][p] of the row's port over the beams and fit (beats, 4) the fit
    mask. Returns new (re, im, exponent) arrays.
    """
    raw = b"".join(int(d).to_bytes(16, "little") for d in data)
    parts = np.frombuffer(raw, dtype="<i2").astype(np.int64).reshape(len(data), 4, 2)
    xr = parts[None, :, :, 0]
    xi = parts[None, :, :, 1]
    wr = np.asarray(weight_re, dtype=np.int64)[:, None, None]
    wi = np.asarray(weight_im, dtype=np.int64)[:, None, None]
    pr = rne_np(wr * xr - wi * xi, 15)
    pi = rne_np(wr * xi + wi * xr, 15)
    e = np.broadcast_to(np.asarray(tuser_exp, dtype=np.int64)[None, :], pr.shape[:2])
    if first:
        tr, ti, top = pr, pi, e.copy()
    else:
        top = np.maximum(stored_exp, e)
        up_s = (top - stored_exp)[..., None]
        up_p = (top - e)[..., None]
        tr = rne_np(stored_re, up_s) + rne_np(pr, up_p)
        ti = rne_np(stored_im, up_s) + rne_np(pi, up_p)
    bits = np.where(fit[None], np.maximum(_sbl_small(tr), _sbl_small(ti)), 0).max(axis=-1)
    h = np.maximum(0, bits - 15)
    out_re = sat_np(rne_np(tr, h[..., None]), 15)
    out_im = sat_np(rne_np(ti, h[..., None]), 15)
    return out_re, out_im, top + h


def weight_arrays(weights, beams, ports):
    """(I, Q) arrays of shape (beams, ports) from weights indexed [b][p] as (I, Q)."""
    w = np.asarray(weights, dtype=np.int64)
    return w[:beams, :ports, 0], w[:beams, :ports, 1]


def form_beams(desc, weights, port_rows):
    """Beam rows and stream exponents of a beam-mode occasion.

    port_rows lists ((port, symbol), beats) in arrival order, with beats as
    [(data, tuser exponent), ...]. weights is indexed [b][p] as (I, Q), with
    zero for a port whose written flag is 0. Returns rows {(beam, symbol):
    [(parts, word exponent), ...]} in the form process_occasion takes, and the
    stream exponent of every beam.
    """
    beams = desc.streams
    beats = desc.row_beats
    w_re, w_im = weight_arrays(weights, beams, desc.ports)
    fit = np.array([fit_lanes(desc, b) for b in range(beats)], dtype=bool)
    shape = (desc.symbols, beams, beats, 4)
    acc_re = np.zeros(shape, dtype=np.int64)
    acc_im = np.zeros(shape, dtype=np.int64)
    acc_exp = np.zeros(shape[:3], dtype=np.int64)
    started = [False] * desc.symbols
    for (port, symbol), row in port_rows:
        data = [d for d, _ in row]
        exps = [e for _, e in row]
        out = beam_accumulate_row(acc_re[symbol], acc_im[symbol], acc_exp[symbol],
                                  not started[symbol], data, exps,
                                  w_re[:, port], w_im[:, port], fit)
        acc_re[symbol], acc_im[symbol], acc_exp[symbol] = out
        started[symbol] = True
    parts = np.stack([acc_re, acc_im], axis=-1).reshape(shape[:3] + (8,)).tolist()
    exps = acc_exp.tolist()
    rows = {}
    for s in range(desc.symbols):
        for b in range(beams):
            rows[(b, s)] = list(zip(parts[s][b], exps[s][b]))
    named = np.ones(beats, dtype=bool) if desc.cov_src == COV_FREE else fit.any(axis=1)
    stream_exp = [int(acc_exp[:, b, named].max()) for b in range(beams)]
    return rows, stream_exp


def port_beat_saturated(data, exponent):
    """Section 2.2 saturated-beat rule on one port beat."""
    return exponent == 15 and any(p in (-32768, 32767) for p in beat_samples(data))


def process_beam_packet(desc, weights, port_rows):
    """Whole beam-mode occasion from its port rows in arrival order."""
    rows, stream_exp = form_beams(desc, weights, port_rows)
    res = process_occasion(desc, rows)
    res.debug["beam_rows"] = rows
    res.debug["beam_exp"] = stream_exp
    saturated = sum(port_beat_saturated(d, e) for _, row in port_rows for d, e in row)
    res.sat_beats = min(saturated, SAT_COUNT_MAX)
    if saturated:
        res.flags |= FLAG_INPUT_SAT
    res.wset = desc.wset
    return res


# ----------------------------------------------------------------------------
# Zadoff-Chu reference and twiddles
# ----------------------------------------------------------------------------

_zc_cache = {}
_twiddle_cache = {}


def zc_reference(u, length):
    key = (u, length)
    if key not in _zc_cache:
        inv = pow(u, -1, length)
        re = np.zeros(length, dtype=np.int64)
        im = np.zeros(length, dtype=np.int64)
        for k in range(length):
            m = (inv * k) % length
            phi = (u * (m * (m + 1) // 2)) % length
            angle = 2.0 * math.pi * phi / length
            re[k] = round_half_away(32767.0 * math.cos(angle))
            im[k] = round_half_away(32767.0 * math.sin(angle))
        _zc_cache[key] = (re, im)
    return _zc_cache[key]


def twiddle(nfft):
    """T(m) for m of 0 to 3N/4, the largest index of the radix-2^2 stages."""
    if nfft not in _twiddle_cache:
        count = 3 * nfft // 4 + 1
        re = np.array([round_half_away(65536.0 * math.cos(2 * math.pi * m / nfft))
                       for m in range(count)], dtype=np.int64)
        im = np.array([round_half_away(65536.0 * math.sin(2 * math.pi * m / nfft))
                       for m in range(count)], dtype=np.int64)
        _twiddle_cache[nfft] = (re, im)
    return _twiddle_cache[nfft]


def twiddle_index(nfft, t):
    """Twiddle indices of odd stage t, shape (4, M / 4) over (f, q)."""
    block = 1 << (nfft.bit_length() - 1 - t + 1)
    q = np.arange(block // 4, dtype=np.int64)
    k = np.array([0, 2, 1, 3], dtype=np.int64)
    return (k[:, None] * q[None, :]) << (t - 1)


def bitrev(n, bits):
    r = 0
    for _ in range(bits):
        r = (r << 1) | (n & 1)
        n >>= 1
    return r


# ----------------------------------------------------------------------------
# Covariance
# ----------------------------------------------------------------------------


def covariance(yr, yi):
    """Exact lower triangle from aligned samples of shape (streams, vectors)."""
    ar = yr.astype(np.int64)
    ai = yi.astype(np.int64)
    n = yr.shape[0]
    acc_re = [[0] * n for _ in range(n)]
    acc_im = [[0] * n for _ in range(n)]
    for i in range(n):
        for j in range(i + 1):
            acc_re[i][j] = int(np.dot(ar[i], ar[j]) + np.dot(ai[i], ai[j]))
            acc_im[i][j] = int(np.dot(ai[i], ar[j]) - np.dot(ar[i], ai[j]))
    return acc_re, acc_im


def normalize(acc_re, acc_im):
    n = len(acc_re)
    diag_max = max(acc_re[i][i] for i in range(n))
    s = bl(diag_max) - 14 if diag_max > 0 else 0

    def one(v):
        if s >= 0:
            return max(-16383, min(16383, rnd(v, s)))
        return v << (-s)

    r_re = [[one(acc_re[i][j]) if j <= i else 0 for j in range(n)] for i in range(n)]
    r_im = [[one(acc_im[i][j]) if j <= i else 0 for j in range(n)] for i in range(n)]
    return s, r_re, r_im


# ----------------------------------------------------------------------------
# Cholesky factor
# ----------------------------------------------------------------------------


def _seed_table():
    table = {}
    for t in range(16, 65):
        c = int(math.floor((1 << 25) / math.sqrt(t) + 0.5))
        while (2 * c - 1) ** 2 * t > (1 << 52):
            c -= 1
        while (2 * c + 1) ** 2 * t <= (1 << 52):
            c += 1
        table[t] = c
    return table


SEED = _seed_table()


def rsqrt(m):
    t = fl(m, 18)
    f = m - (t << 18)
    y0 = SEED[t] - fl((SEED[t] - SEED[t + 1]) * f, 18)
    u = fl(y0 * y0, 22)
    v = fl(m * u, 24)
    return fl(y0 * (3 * (1 << 22) - v), 23)


@dataclass
class Factor:
    l_re: list
    l_im: list
    rm: list
    re: list
    dm: list
    de: list
    w_re: list = None
    w_im: list = None
    pivots: list = None


def identity_factor(n):
    zero = [[0] * n for _ in range(n)]
    return Factor([row[:] for row in zero], [row[:] for row in zero],
                  [32768] * n, [0] * n, [32767] * n, [0] * n)


def cholesky(r_re, r_im, loading):
    """One attempt on R + loading on the diagonal; None when it fails."""
    n = len(r_re)
    w_re = [[0] * n for _ in range(n)]
    w_im = [[0] * n for _ in range(n)]
    fac = Factor([[0] * n for _ in range(n)], [[0] * n for _ in range(n)],
                 [0] * n, [0] * n, [0] * n, [0] * n, w_re, w_im, [0] * n)
    for k in range(n):
        p = (r_re[k][k] + loading) << 33
        for m in range(k):
            p -= w_re[k][m] ** 2 + w_im[k][m] ** 2
        fac.pivots[k] = p
        if p <= 0 or p < (1 << 30):
            return None
        b = bl(p)
        q = (b + 1) // 2
        mant = fl(p << 24, 2 * q)
        y1 = rsqrt(mant)
        for i in range(k + 1, n):
            g_re = r_re[i][k] << 33
            g_im = r_im[i][k] << 33
            for m in range(k):
                # W(i,m) x conj(W(k,m))
                g_re -= w_re[i][m] * w_re[k][m] + w_im[i][m] * w_im[k][m]
                g_im -= w_im[i][m] * w_re[k][m] - w_re[i][m] * w_im[k][m]
            h_re = fl(g_re * 4, q)
            h_im = fl(g_im * 4, q)
            w_re[i][k] = sat(rnd(h_re * y1, 24), 26)
            w_im[i][k] = sat(rnd(h_im * y1, 24), 26)
            fac.l_re[i][k] = sat(rnd(w_re[i][k], 9), 16)
            fac.l_im[i][k] = sat(rnd(w_im[i][k], 9), 16)
        re = 24 - q
        rm = rnd(y1, 7)
        fac.dm[k] = min(rnd(mant * y1, 31), 32767)
        fac.de[k] = -re
        if rm == 65536:
            rm = 32768
            re += 1
        if re > 15:
            return None
        fac.rm[k] = rm
        fac.re[k] = re
    return fac


def factorize(r_re, r_im, load, retry_load, bypass):
    """Return (factor, flags, identity) after retry and fallback."""
    n = len(r_re)
    if bypass:
        return identity_factor(n), FLAG_BYPASS, True
    fac = cholesky(r_re, r_im, load)
    if fac is not None:
        return fac, 0, False
    fac = cholesky(r_re, r_im, load + retry_load)
    if fac is not None:
        return fac, FLAG_RETRY, False
    return identity_factor(n), FLAG_RETRY | FLAG_FALLBACK, True


# ----------------------------------------------------------------------------
# Whitening
# ----------------------------------------------------------------------------


def row_scales(fac):
    """G_i of section 7.5, the largest reciprocal exponent up to row i."""
    scales, largest = [], 0
    for exponent in fac.re:
        largest = max(largest, exponent)
        scales.append(largest)
    return scales


def whiten(fac, z_re, z_im):
    """Forward substitution of int64 arrays of shape (streams, ...)."""
    n = z_re.shape[0]
    x_re = np.zeros(z_re.shape, dtype=object)
    x_im = np.zeros(z_im.shape, dtype=object)
    scale = row_scales(fac)
    saturated = False
    for i in range(n):
        acc_re = z_re[i].astype(object) * 256
        acc_im = z_im[i].astype(object) * 256
        for j in range(i):
            lr = fac.l_re[i][j]
            li = fac.l_im[i][j]
            if lr == 0 and li == 0:
                continue
            shift = 15 - scale[j]
            acc_re = acc_re - ((lr * x_re[j] - li * x_im[j]) >> shift)
            acc_im = acc_im - ((lr * x_im[j] + li * x_re[j]) >> shift)
        down = 15 + scale[i] - fac.re[i]
        vr = (acc_re * fac.rm[i] + (1 << (down - 1))) >> down
        vi = (acc_im * fac.rm[i] + (1 << (down - 1))) >> down
        x_re[i] = np.clip(vr, -(1 << 29), (1 << 29) - 1)
        x_im[i] = np.clip(vi, -(1 << 29), (1 << 29) - 1)
        if np.any(x_re[i] != vr) or np.any(x_im[i] != vi):
            saturated = True
    return x_re.astype(np.int64), x_im.astype(np.int64), saturated


# ----------------------------------------------------------------------------
# Inverse FFT
# ----------------------------------------------------------------------------


def ifft_dif(x_re, x_im):
    """Radix-2^2 DIF inverse transform over the last axis, bins in natural order."""
    nfft = x_re.shape[-1]
    stages = nfft.bit_length() - 1
    tw_re, tw_im = twiddle(nfft)
    batch = x_re.shape[:-1]
    xr = x_re.astype(np.int64)
    xi = x_im.astype(np.int64)
    for t in range(stages):
        h = nfft >> (t + 1)
        xr = xr.reshape(batch + (nfft // (2 * h), 2, h))
        xi = xi.reshape(batch + (nfft // (2 * h), 2, h))
        ar, br = xr[..., 0, :], xr[..., 1, :]
        ai, bi = xi[..., 0, :], xi[..., 1, :]
        sr = (ar + br + 1) >> 1
        si = (ai + bi + 1) >> 1
        dr = sat_np((ar - br + 1) >> 1, 18)
        di = sat_np((ai - bi + 1) >> 1, 18)

        # even stage: +j on the second half of each difference span
        if t % 2 == 0:
            upper = slice(h // 2, h)
            dr[..., upper], di[..., upper] = -di[..., upper], dr[..., upper].copy()

        xr = np.stack([sr, dr], axis=-2).reshape(batch + (nfft,))
        xi = np.stack([si, di], axis=-2).reshape(batch + (nfft,))

        # odd stage: twiddle of the pair over blocks of M
        if t % 2 == 1:
            block = 1 << (stages - t + 1)
            index = twiddle_index(nfft, t)
            trr = tw_re[index]
            tii = tw_im[index]
            shape = batch + (nfft // block, 4, block // 4)
            vr = xr.reshape(shape)
            vi = xi.reshape(shape)
            pr = sat_np(rnd_np(vr * trr - vi * tii, 16), 18)
            pi = sat_np(rnd_np(vr * tii + vi * trr, 16), 18)
            xr = pr.reshape(batch + (nfft,))
            xi = pi.reshape(batch + (nfft,))
    order = np.array([bitrev(n, stages) for n in range(nfft)])
    return xr[..., order], xi[..., order]


# ----------------------------------------------------------------------------
# Occasion processing
# ----------------------------------------------------------------------------


@dataclass
class Detection:
    preamble: int
    root_entry: int
    shift: int
    timing: int
    n_out: int
    peak: int
    noise: int
    ghost: int = 0


@dataclass
class Tie:
    """Equal values met by the restricted scan in one searched zone.

    metric_bins holds the other zone bins whose combined metric equals that of
    the peak, in the order of w_v, and terms the ghost terms that share the
    largest value at the peak, in the order of GHOST_ORDER.
    """
    root_entry: int
    shift: int
    preamble: int
    detected: bool
    peak_bin: int
    first_bin: int
    metric_bins: list
    terms: tuple


@dataclass
class Result:
    status: int = STATUS_OK
    flags: int = 0
    sat_beats: int = 0
    cov_exp: int = 0
    f_max: int = 0
    cov_src: int = COV_SEQUENCE
    noise_sum: int = 0
    noise_bins: int = 0
    roots_short: int = 0
    searched: int = 0
    cs_set: int = CS_UNRESTRICTED
    wset: int = 0
    detections: list = field(default_factory=list)
    profiles: list = field(default_factory=list)
    debug: dict = field(default_factory=dict)
    ties: list = field(default_factory=list)


def power_fields(x):
    e = max(0, bl(x) - 24) if x > 0 else 0
    return fl(x, e), e


def detect(desc, profile, root_entry):
    """Zones, peaks, noise floor and threshold of one root."""
    return detect_root(desc, profile, root_entry)[0]


def detect_root(desc, profile, root_entry):
    """Detections of one root with its noise sum and noise bin count."""
    length = desc.length
    nfft = desc.nfft
    ncs = desc.ncs_eff
    bins = np.arange(nfft, dtype=np.int64)
    peaks = []
    for v in range(desc.shifts):
        cv = v * ncs
        wv = (bins * length + cv * nfft) % (length * nfft)
        members = np.nonzero(wv < ncs * nfft)[0]
        best = None
        for n in members:
            key = (int(profile[n]), -int(wv[n]))
            if best is None or key > best[0]:
                best = (key, int(n), int(wv[n]))
        peaks.append(best)
    window = np.zeros(nfft, dtype=bool)
    for _, n, _ in peaks:
        for d in range(-desc.window, desc.window + 1):
            window[(n + d) % nfft] = True
    outside = ~window
    n_out = int(np.count_nonzero(outside))
    noise = int(sum(int(p) for p in profile[outside]))
    found = []
    for v, (key, n, wv) in enumerate(peaks):
        p = root_entry * desc.shifts + v
        if p >= desc.preambles:
            continue
        peak = key[0]
        if peak * n_out * 256 > desc.threshold * noise:
            found.append(Detection(p, root_entry, v, wv, n_out, peak, noise))
    return found, noise, n_out


def detect_root_restricted(desc, profile, root_entry, du, sign, starts, base, ties=None):
    """Combined metric, ghost term, noise floor and threshold of one correlated root.

    When a list is given as ties, a Tie is appended for every searched zone
    whose peak or ghost term was decided by a tie rule.
    """
    length = desc.length
    nfft = desc.nfft
    ncs = desc.ncs
    span = length * nfft
    offsets = ghost_offsets(du, desc.cs_set, nfft, length)
    offset = dict(offsets)
    terms = len(offsets)
    power = np.asarray(profile, dtype=np.int64)
    bins = np.arange(nfft, dtype=np.int64)

    # zone peaks on the combined metric
    peaks = []
    for start in starts:
        wv = (bins * length + start * nfft) % span
        members = np.nonzero(wv < ncs * nfft)[0]
        metric = sum(power[(members + g) % nfft] for _, g in offsets)
        best = None
        for n, m in zip(members.tolist(), metric.tolist()):
            key = (m, -int(wv[n]))
            if best is None or key > best[0]:
                best = (key, n)
        peak_bin = best[1]

        # ghost term, ties in the order 0, -1, +1, -2, +2
        ghost = None
        values = {}
        for k in GHOST_ORDER:
            if k not in offset:
                continue
            value = int(power[(peak_bin + offset[k]) % nfft])
            values[k] = value
            if ghost is None or value > ghost[1]:
                ghost = (k, value)
        k_star = ghost[0]
        moved = (peak_bin + offset[k_star]) % nfft
        timing = ((moved * length + start * nfft) % span - k_star * du * nfft) % span
        peaks.append((best[0][0], peak_bin, k_star, timing))

        # ties met in this zone
        if ties is not None and base + len(peaks) - 1 < desc.preambles:
            order = sorted(zip(wv[members].tolist(), members.tolist(), metric.tolist()))
            equal = [n for _, n, m in order if m == best[0][0] and n != peak_bin]
            shared = tuple(k for k in values if values[k] == ghost[1])
            if equal or len(shared) > 1:
                ties.append(Tie(root_entry, len(peaks) - 1, base + len(peaks) - 1, False,
                                peak_bin, order[0][1], equal, shared))

    # window set over every term of every zone
    window = np.zeros(nfft, dtype=bool)
    for _, peak_bin, _, _ in peaks:
        for _, g in offsets:
            for d in range(-desc.window, desc.window + 1):
                window[(peak_bin + g + d) % nfft] = True
    outside = ~window
    n_out = int(np.count_nonzero(outside))
    noise = int(sum(int(p) for p in power[outside]))

    found = []
    for v, (metric, _, k_star, timing) in enumerate(peaks):
        p = base + v
        if p >= desc.preambles:
            continue
        if metric * n_out * 256 > desc.threshold * terms * noise:
            found.append(Detection(p, root_entry, v, timing, n_out, metric, noise,
                                   sign * k_star))
    if ties is not None:
        detected = {d.preamble for d in found}
        for tie in ties:
            if tie.root_entry == root_entry:
                tie.detected = tie.preamble in detected
    return found, noise, n_out


def process_occasion(desc, rows, keep_profiles=False):
    """rows[(stream, symbol)] = list of (parts, word exponent) per beat."""
    n = desc.streams
    length = desc.length
    nfft = desc.nfft
    row_sc = desc.row_beats * 4
    kbar = desc.kbar
    res = Result(cov_src=desc.cov_src, cs_set=desc.cs_set)

    # stored words
    mant_re = np.zeros((n, desc.symbols, row_sc), dtype=np.int64)
    mant_im = np.zeros((n, desc.symbols, row_sc), dtype=np.int64)
    wexp = np.zeros((n, desc.symbols, row_sc), dtype=np.int64)
    for (a, s), words in rows.items():
        for b, (parts, e) in enumerate(words):
            for j in range(4):
                mant_re[a, s, 4 * b + j] = parts[2 * j]
                mant_im[a, s, 4 * b + j] = parts[2 * j + 1]
                wexp[a, s, 4 * b + j] = e

    # alignment
    seq = slice(kbar, kbar + length)
    free = np.ones(row_sc, dtype=bool)
    free[seq] = False
    if desc.cov_src == COV_FREE:
        stream_exp = wexp.reshape(n, -1).max(axis=1)
    else:
        stream_exp = wexp[:, :, seq].reshape(n, -1).max(axis=1)
    shift = stream_exp[:, None, None] - wexp
    if desc.cov_src == COV_FREE:
        all_re = rnd_np(mant_re, shift)
        all_im = rnd_np(mant_im, shift)
        y_re = all_re[:, :, seq]
        y_im = all_im[:, :, seq]
        cov_re = all_re[:, :, free].reshape(n, -1)
        cov_im = all_im[:, :, free].reshape(n, -1)
    else:
        y_re = rnd_np(mant_re, shift)[:, :, seq]
        y_im = rnd_np(mant_im, shift)[:, :, seq]
        cov_re = y_re.reshape(n, -1)
        cov_im = y_im.reshape(n, -1)

    # covariance
    acc_re, acc_im = covariance(cov_re, cov_im)
    s, r_re, r_im = normalize(acc_re, acc_im)
    res.cov_exp = s
    fac, flags, identity = factorize(r_re, r_im, desc.load, desc.retry_load, desc.bypass)
    res.flags |= flags
    res.debug.update(dict(stream_exp=stream_exp, acc_re=acc_re, acc_im=acc_im,
                          r_re=r_re, r_im=r_im, factor=fac))

    # combining
    c = (desc.ncoh - 1).bit_length()
    z_re = np.zeros((n, desc.groups, length), dtype=np.int64)
    z_im = np.zeros((n, desc.groups, length), dtype=np.int64)
    for g in range(desc.groups):
        group = slice(g * desc.ncoh, (g + 1) * desc.ncoh)
        z_re[:, g] = sat_np(rnd_np(y_re[:, group].sum(axis=1), c), 15)
        z_im[:, g] = sat_np(rnd_np(y_im[:, group].sum(axis=1), c), 15)

    # whitening
    x_re, x_im, wsat = whiten(fac, z_re, z_im)
    if wsat:
        res.flags |= FLAG_WHITEN_SAT
    full_re = np.zeros((n, desc.groups, row_sc), dtype=np.int64)
    full_im = np.zeros((n, desc.groups, row_sc), dtype=np.int64)
    full_re[:, :, seq] = x_re
    full_im[:, :, seq] = x_im
    words_re = full_re.reshape(n, desc.groups, desc.row_beats, 4)
    words_im = full_im.reshape(n, desc.groups, desc.row_beats, 4)
    bits = np.maximum(sbl_np(words_re).max(axis=-1), sbl_np(words_im).max(axis=-1))
    h = np.maximum(0, bits - 15)
    out_re = sat_np(rnd_np(words_re, h[..., None]), 15)
    out_im = sat_np(rnd_np(words_im, h[..., None]), 15)
    base = stream_exp if identity else np.array(row_scales(fac), dtype=np.int64)
    word_exp = base[:, None, None] + h
    # the identity path holds E + h in 5 bits
    out_exp = word_exp % 32 if identity else word_exp
    row_exp = out_exp.max(axis=-1)
    f_max = int(row_exp.max())
    res.f_max = f_max
    res.debug.update(dict(x_re=x_re, x_im=x_im, row_exp=row_exp, z_re=z_re, z_im=z_im,
                          word_exp=word_exp))

    # correlator input aligned to the row exponent
    word_shift = (row_exp[:, :, None] - out_exp)
    w_re = rnd_np(out_re, word_shift[..., None]).reshape(n, desc.groups, row_sc)[:, :, seq]
    w_im = rnd_np(out_im, word_shift[..., None]).reshape(n, desc.groups, row_sc)[:, :, seq]
    prof_shift = 2 * (f_max - row_exp)

    def root_profile(u):
        g_re, g_im = zc_reference(u, length)
        zr = np.zeros((n, desc.groups, nfft), dtype=np.int64)
        zi = np.zeros((n, desc.groups, nfft), dtype=np.int64)
        zr[:, :, :length] = sat_np(rnd_np(w_re * g_re + w_im * g_im, 13), 18)
        zi[:, :, :length] = sat_np(rnd_np(w_im * g_re - w_re * g_im, 13), 18)
        xr, xi = ifft_dif(zr, zi)
        power = rnd_np(xr * xr + xi * xi, prof_shift[:, :, None])
        profile = power.sum(axis=(0, 1))
        if keep_profiles:
            res.profiles.append(profile)
        return profile

    # roots
    if desc.cs_set == CS_UNRESTRICTED:
        for r, u in enumerate(desc.roots):
            found, noise, n_out = detect_root(desc, root_profile(u), r)
            res.detections.extend(found)
            res.noise_sum += noise
            res.noise_bins += n_out
    else:
        walked, res.searched, res.roots_short = root_walk(desc)
        res.debug["walk"] = walked
        for root in walked:
            if not root.starts:
                continue
            found, noise, n_out = detect_root_restricted(
                desc, root_profile(root.u), root.r, root.du, root.s, root.starts, root.base,
                res.ties)
            res.detections.extend(found)
            res.noise_sum += noise
            res.noise_bins += n_out
    res.detections.sort(key=lambda d: d.preamble)
    return res


def process_packet(desc, beats):
    """Process raw rows {(stream, symbol): [(data, tuser exponent), ...]}."""
    rows = {}
    saturated = 0
    for key, words in beats.items():
        stored = []
        for beat, (data, exponent) in enumerate(words):
            parts, wexp, sat_beat = store_beat(data, exponent, fit_lanes(desc, beat))
            stored.append((parts, wexp))
            saturated += sat_beat
        rows[key] = stored
    res = process_occasion(desc, rows)
    res.sat_beats = saturated
    if saturated:
        res.flags |= FLAG_INPUT_SAT
    return res


# ----------------------------------------------------------------------------
# Report records
# ----------------------------------------------------------------------------


def header_record(status, tag, seq, ndet=0, flags=0, sat_beats=0, cov_exp=0, f_max=0,
                  cov_src=0, noise_sum=0, noise_bins=0, roots_short=0, searched=0,
                  cs_set=0, wset=0):
    nm, ne = power_fields(noise_sum)
    assert ne < 64 and noise_bins < (1 << 16), (noise_sum, noise_bins)
    assert 0 <= searched <= 64, searched
    rec = 1 | (status << 4) | ((tag & 0xFF) << 8) | ((seq & 0xFFFF) << 16)
    rec |= (ndet & 0x7F) << 32
    rec |= (wset & 1) << 39
    rec |= (flags & 0x2F) << 40
    rec |= (roots_short & 1) << 44
    rec |= (searched & 0x3) << 46
    rec |= min(sat_beats, 0x1FFF) << 48
    rec |= ((searched >> 2) & 0x7) << 61
    rec |= (cov_exp & 0xFF) << 64
    rec |= (f_max & 0x1F) << 72
    rec |= (cov_src & 1) << 77
    rec |= ((searched >> 5) & 0x3) << 78
    rec |= nm << 80
    rec |= ne << 104
    rec |= (cs_set & 0x3) << 110
    rec |= noise_bins << 112
    return rec


def detection_record(d):
    pm, pe = power_fields(d.peak)
    nm, ne = power_fields(d.noise)
    assert -2 <= d.ghost <= 2, d.ghost
    rec = 2 | ((d.ghost & 0x7) << 4) | (d.preamble << 8) | (d.root_entry << 16) \
        | (d.shift << 24)
    rec |= d.timing << 32
    rec |= d.n_out << 52
    rec |= pm << 64
    rec |= pe << 88
    rec |= nm << 96
    rec |= ne << 120
    return rec


def report_records(result, tag, seq):
    if result.status != STATUS_OK:
        return [header_record(result.status, tag, seq, sat_beats=result.sat_beats)]
    recs = [header_record(STATUS_OK, tag, seq, len(result.detections), result.flags,
                          result.sat_beats, result.cov_exp, result.f_max, result.cov_src,
                          result.noise_sum, result.noise_bins, result.roots_short,
                          result.searched, result.cs_set, result.wset)]
    recs.extend(detection_record(d) for d in result.detections)
    return recs


# ----------------------------------------------------------------------------
# Ring registers
# ----------------------------------------------------------------------------

RING_MIN_RECORDS = 66
RECORD_BYTES = 16


class RingRegisters:
    """RING_BASE, RING_SIZE, CTRL.RING_ENABLE, HALTED and IRQ_STATUS.RING_CFG."""

    def __init__(self, addr_width=40):
        self.addr_width = addr_width
        self.base = 0
        self.size = 0
        self.enable = 0
        self.halted = 0
        self.ring_cfg = 0
        self.rewritten = False

    def crosses_top(self):
        return self.base + self.size * RECORD_BYTES > (1 << self.addr_width)

    def writable(self):
        return not self.enable or self.halted

    def write_base(self, high, value):
        """Return True when the write completes with PSLVERR."""
        if not self.writable():
            return True
        if high:
            top = value & ((1 << (self.addr_width - 32)) - 1)
            self.base = (self.base & 0xFFFFFFFF) | (top << 32)
        else:
            self.base = (self.base & ~0xFFFFFFFF) | (value & 0xFFFFFFF0)
        self.rewritten = True
        return False

    def write_size(self, value):
        """Return True when the write completes with PSLVERR."""
        value &= 0xFFFFF
        if not self.writable():
            return True
        if value < RING_MIN_RECORDS:
            self.ring_cfg = 1
            return False
        self.size = value
        self.rewritten = True
        return False

    def set_enable(self, value):
        """CTRL.RING_ENABLE write; clearing assumes the writer holds no report."""
        if value and not self.enable:
            if self.size < RING_MIN_RECORDS or self.crosses_top():
                self.ring_cfg = 1
                return
            self.rewritten = False
        self.enable = value

    def halt(self):
        self.halted = 1
        self.rewritten = False

    def resume(self):
        """CMD.RESUME; return (resumed, RING_PROD reset)."""
        if not self.halted:
            return False, False
        if self.crosses_top():
            self.ring_cfg = 1
            return False, False
        self.halted = 0
        reset = self.rewritten
        self.rewritten = False
        return True, reset


# ----------------------------------------------------------------------------
# Register pages
# ----------------------------------------------------------------------------

NUM_CONTEXTS = 4
PAGE_BYTES = 0x1000
APB_ADDR_W = 15

# global page
GLOBAL_ID = 0x000
GLOBAL_CAPS = 0x004
GLOBAL_CTRL = 0x008
GLOBAL_STATUS = 0x010
GLOBAL_IRQ_STATUS = 0x014
GLOBAL_IRQ_ENABLE = 0x018
GLOBAL_IRQ_SUMMARY = 0x01C
GLOBAL_QUOTA = 0x020
GLOBAL_DISCARDS = 0x060
GLOBAL_GATED = 0x080
GATED_DOMAINS = 13


def page_address(ctx, offset):
    """Byte address of a register, in the global page when ctx is None."""
    return (0 if ctx is None else PAGE_BYTES * (ctx + 1)) + offset


def quota_address(ctx):
    return page_address(None, GLOBAL_QUOTA + 4 * ctx)


def set_num_contexts(count):
    """Context count of the build under test, 4 unless a case names another."""
    global NUM_CONTEXTS
    if count not in (1, 2, 4):
        raise ValueError(f"NUM_CONTEXTS {count} is not 1, 2 or 4")
    NUM_CONTEXTS = count


def default_quota(num_contexts=None):
    return QUEUE_DEPTH // (num_contexts or NUM_CONTEXTS)


# ----------------------------------------------------------------------------
# Weight registers
# ----------------------------------------------------------------------------

REG_WADDR = 0x070
REG_WDATA = 0x074
REG_WCMD = 0x078
REG_WSTATUS = 0x07C
REG_WWRITTEN = 0x0C0


def strobe_mask(strobe):
    return sum(0xFF << (8 * k) for k in range(4) if (strobe >> k) & 1)


class WeightRegisters:
    """WADDR, WDATA, WCMD, WSTATUS and WWRITTEN with the weight memory of both sets.

    Locks are held by the descriptor queue, so every access that can be
    refused takes the lock bits of both sets.
    """

    def __init__(self, num_streams):
        self.num_streams = num_streams
        self.memory = [[[0] * num_streams for _ in range(MAX_PORTS)]
                       for _ in range(WEIGHT_SETS)]
        self.written = [[False] * MAX_PORTS for _ in range(WEIGHT_SETS)]
        self.staging = [0] * num_streams
        self.ready = [0] * WEIGHT_SETS
        self.waddr = 0

    @property
    def waddr_mask(self):
        return (self.num_streams - 1) | ((MAX_PORTS - 1) << 4) | (1 << 10)

    def fields(self):
        """(set, port, beam) of WADDR."""
        return (self.waddr >> 10) & 1, (self.waddr >> 4) & 0x3F, self.waddr & 0xF

    def _advance(self):
        wset, port, beam = self.fields()
        index = (wset * MAX_PORTS + port) * self.num_streams + beam + 1
        index %= WEIGHT_SETS * MAX_PORTS * self.num_streams
        beam = index % self.num_streams
        port = (index // self.num_streams) % MAX_PORTS
        wset = index // (self.num_streams * MAX_PORTS)
        self.waddr = beam | (port << 4) | (wset << 10)

    def write_waddr(self, value, strobe=0xF):
        mask = strobe_mask(strobe)
        self.waddr = ((self.waddr & ~mask) | (value & mask)) & self.waddr_mask

    def write_wdata(self, value, strobe=0xF, locks=(0, 0)):
        """Return True when the write completes with PSLVERR."""
        wset, port, beam = self.fields()
        if locks[wset]:
            return True
        mask = strobe_mask(strobe)
        self.staging[beam] = (self.staging[beam] & ~mask) | (value & mask)
        self.ready[wset] = 0
        if beam == self.num_streams - 1:
            self.memory[wset][port] = list(self.staging)
            self.written[wset][port] = True
            self.staging = [0] * self.num_streams
        self._advance()
        return False

    def stored(self, wset, port, beam):
        return self.memory[wset][port][beam] if self.written[wset][port] else 0

    def read_wdata(self):
        wset, port, beam = self.fields()
        value = self.stored(wset, port, beam)
        self._advance()
        return value

    def write_wcmd(self, value, strobe=0xF):
        value &= strobe_mask(strobe)
        for wset in range(WEIGHT_SETS):
            if (value >> wset) & 1:
                self.ready[wset] = 1

    def read_wstatus(self, locks=(0, 0)):
        return self.ready[0] | (self.ready[1] << 1) | (int(bool(locks[0])) << 2) \
            | (int(bool(locks[1])) << 3)

    def read_wwritten(self, index):
        """WWRITTEN[index]: set index // 2, ports 32 (index % 2) upwards."""
        wset, half = divmod(index, 2)
        flags = self.written[wset][32 * half:32 * half + 32]
        return sum(1 << k for k, flag in enumerate(flags) if flag)

    def matrix(self, wset):
        """Weights of a set indexed [b][p] as (I, Q), zero for unwritten ports."""
        return [[weight_parts(self.stored(wset, p, b)) for p in range(MAX_PORTS)]
                for b in range(self.num_streams)]

    def reset(self):
        self.written = [[False] * MAX_PORTS for _ in range(WEIGHT_SETS)]
        self.staging = [0] * self.num_streams
        self.ready = [0] * WEIGHT_SETS
        self.waddr = 0


# ----------------------------------------------------------------------------
# Block: contexts, push, ingress matching, abort and report order
# ----------------------------------------------------------------------------

# Beam mode counts only gap cycles with TREADY high. TREADY is low in every
# other cycle and for up to six cycles after a row start, so a gap of twice
# the limit plus a margin always times out and a gap below the limit never does.
BEAM_GAP_MARGIN = 16


def beam_gap_bounds(timeout):
    """Longest beam-mode gap that never times out and shortest that always does."""
    return timeout - 1, 2 * timeout + BEAM_GAP_MARGIN


@dataclass
class Entry:
    desc: Descriptor
    seq: int
    ctx: int = 0
    section: int = 0
    state: str = "waiting"
    result: Result = None
    rows: dict = None
    sat_beats: int = 0
    last_packet: int = -1
    reported: bool = False
    weights: list = None
    lock: bool = False
    order: int = None
    floating: bool = False
    ended: bool = False


class ContextState:
    """Registers and counters that every context holds for itself."""

    def __init__(self, num_streams, addr_width=40):
        self.enable = 1
        self.seq = 0
        self.discards = 0
        self.resetting = False
        self.refused_lock = None
        self.abort_miss = 0
        self.section = 0
        self.weights = WeightRegisters(num_streams)
        self.ring = RingRegisters(addr_width)


class Block:
    """Descriptor queue, ingress matching and report order of every context.

    Occasions are told apart by their entry, never by their tag. The model
    is not cycle accurate: every event is applied in the order in which the
    caller gives it, which for the stream is the order of the beats.
    """

    def __init__(self, num_streams, num_contexts=None):
        num_contexts = num_contexts or NUM_CONTEXTS
        self.num_streams = num_streams
        self.num_contexts = num_contexts
        self.global_enable = 1
        self.quotas = [default_quota(num_contexts)] * num_contexts
        self.contexts = [ContextState(num_streams) for _ in range(num_contexts)]
        self.entries = []
        self.resets = []
        self.discards_unknown = 0
        self.packet = None
        self.packet_index = -1
        self.tlast_count = 0
        self.order = 0

    # single-context views, context 0

    @property
    def enable(self):
        return self.global_enable

    @enable.setter
    def enable(self, value):
        self.global_enable = value

    @property
    def weights(self):
        return self.contexts[0].weights

    @property
    def discards(self):
        return self.contexts[0].discards

    @property
    def seq(self):
        return self.contexts[0].seq

    # queue

    def live(self, ctx=None):
        """Accepted entries whose reports are not committed, of one context or all."""
        return [e for e in self.entries if not e.reported and not e.ended
                and (ctx is None or e.ctx == ctx)]

    def queued(self, ctx=None):
        return len(self.live(ctx))

    def queued_tags(self, ctx=0):
        return {e.desc.tag & 0xFF for e in self.live(ctx)}

    def write_quota(self, ctx, value):
        """QUOTA[ctx] write; return True when it completes with PSLVERR."""
        value &= 0x1F
        if sum(self.quotas) - self.quotas[ctx] + value > QUEUE_DEPTH:
            return True
        self.quotas[ctx] = value
        return False

    def queue_full(self, ctx):
        """STATUS.QUEUE_FULL of a context."""
        return self.queued() >= QUEUE_DEPTH or self.queued(ctx) >= self.quotas[ctx]

    def _enter(self, entry, floating=False):
        """The ingress outcome of entry is decided: it enters the processing order."""
        entry.order = self.order
        entry.floating = floating
        self.order += 1

    # host side

    def push(self, desc, root_written=None, roots_field=None, ctx=0):
        """Push decision; a beam-mode push locks its set whatever the outcome.

        The lock of a refused push lasts until PUSH_RESULT shows the refusal,
        that is until push_result_seen or the next push of the context.
        """
        state = self.contexts[ctx]
        state.refused_lock = None
        enable = self.global_enable and state.enable and not state.resetting
        reason = push_check(desc, self.num_streams, self.queued(), enable, root_written,
                            roots_field, self.queued_tags(ctx), state.weights.ready,
                            self.quotas[ctx], self.queued(ctx))
        beam = desc.ports_log2 != 0
        if reason:
            if beam:
                state.refused_lock = desc.wset & 1
            return reason, None
        entry = Entry(desc, state.seq, ctx=ctx, section=state.section)
        if beam:
            entry.lock = True
            entry.weights = state.weights.matrix(desc.wset & 1)
        state.seq = (state.seq + 1) & 0xFFFF
        self.entries.append(entry)
        return 0, entry

    def push_result_seen(self, ctx=0):
        self.contexts[ctx].refused_lock = None

    def locks(self, ctx=0):
        """WSTATUS.LOCK0 and LOCK1 of a context."""
        held = [0] * WEIGHT_SETS
        for e in self.entries:
            if e.lock and e.ctx == ctx:
                held[e.desc.wset & 1] = 1
        refused = self.contexts[ctx].refused_lock
        if refused is not None:
            held[refused] = 1
        return tuple(held)

    def weight_write(self, addr, value, strobe=0xF, ctx=0):
        """Write to a weight register; return True when it completes with PSLVERR."""
        regs = self.contexts[ctx].weights
        if addr == REG_WADDR:
            regs.write_waddr(value, strobe)
        elif addr == REG_WDATA:
            return regs.write_wdata(value, strobe, self.locks(ctx))
        elif addr == REG_WCMD:
            regs.write_wcmd(value, strobe)
        else:
            return True
        return False

    def weight_read(self, addr, ctx=0):
        """Read data of a weight register."""
        regs = self.contexts[ctx].weights
        if addr == REG_WADDR:
            return regs.waddr
        if addr == REG_WDATA:
            return regs.read_wdata()
        if addr == REG_WCMD:
            return 0
        if addr == REG_WSTATUS:
            return regs.read_wstatus(self.locks(ctx))
        return regs.read_wwritten((addr - REG_WWRITTEN) // 4)

    def abort(self, tag, ctx=0, ordered=False):
        """CMD.ABORT of a context; return the aborted entry or None.

        A miss sets the context's ABORT_MISS, and an abort while the context
        is resetting is ignored without status. An abort decides the outcome
        of a waiting or open occasion at the APB write, whose cycle against
        the stream the model knows only when the caller says ordered.
        """
        state = self.contexts[ctx]
        if state.resetting:
            return None
        target = next((e for e in self.live(ctx) if e.state != "started"), None)
        if target is None or target.desc.tag != tag:
            state.abort_miss = 1
            return None
        if target.state == "open":
            self.packet["dropped"] = True
        if target.state in ("waiting", "open"):
            self._enter(target, floating=not ordered)
        target.lock = False
        target.state = "done"
        target.result = Result(status=STATUS_ABORTED, sat_beats=target.sat_beats)
        return target

    def _first(self, count, ctx):
        """The first count entries of a context's current section, or of all entries."""
        if ctx is None:
            return [e for e in self.entries if not e.ended][:count]
        section = self.contexts[ctx].section
        return [e for e in self.entries
                if e.ctx == ctx and e.section == section and not e.ended][:count]

    def mark_started(self, count, ctx=None):
        """Reports of the first count entries have started."""
        for e in self._first(count, ctx):
            if e.state in ("done", "complete"):
                e.state = "started"

    def mark_reported(self, count, ctx=None):
        for e in self._first(count, ctx):
            e.reported = True
            e.lock = False

    def context_reset(self, ctx, may_commit=0):
        """CMD.RESET of a context, up to the cycle in which RESETTING rises.

        The first may_commit uncommitted reports of the context can still be
        committed before the reset takes them, so they stay expected in the
        old section of the context, and the testbench accepts them or their
        absence. Every other occasion of the context is ended without a report.
        """
        state = self.contexts[ctx]
        pending = self.live(ctx)
        for e in pending[:may_commit]:
            if e.result is None:
                raise ValueError("an occasion without a result cannot commit")
            e.reported = True
            e.lock = False
        for e in pending[may_commit:]:
            e.ended = True
            e.lock = False
            if e.state == "open":
                self.packet["dropped"] = True
            e.state = "ended"
        state.resetting = True
        state.seq = 0
        state.discards = 0
        state.refused_lock = None
        state.abort_miss = 0
        state.section += 1
        state.ring.enable = 0
        state.ring.halted = 0
        state.ring.rewritten = False
        self.resets.append((len(self.entries), ctx))

    def context_reset_done(self, ctx):
        """RESETTING has fallen."""
        self.contexts[ctx].resetting = False

    # stream side

    def _start_packet(self, tag, ctx):
        self.packet_index += 1
        if ctx >= self.num_contexts:
            self.discards_unknown = min(self.discards_unknown + 1, 0xFFFF)
            self.packet = dict(tag=tag, ctx=ctx, entry=None, dropped=True)
            return
        state = self.contexts[ctx]
        waiting = [e for e in self.live(ctx) if e.state == "waiting"]
        match = next((e for e in waiting if e.desc.tag == tag), None)
        if match is None or not state.enable or state.resetting:
            state.discards = min(state.discards + 1, 0xFFFF)
            self.packet = dict(tag=tag, ctx=ctx, entry=None, dropped=True)
            return
        for e in waiting:
            if e is match:
                break
            e.state = "done"
            e.lock = False
            e.result = Result(status=STATUS_MISSING_DATA)
            self._enter(e)
        match.state = "open"
        match.rows = {}
        match.sat_beats = 0
        self.packet = dict(tag=tag, ctx=ctx, entry=match, dropped=False, row=None, count=0)

    def _drop(self, status):
        entry = self.packet["entry"]
        entry.state = "done"
        entry.lock = False
        entry.result = Result(status=status, sat_beats=entry.sat_beats)
        self.packet["dropped"] = True
        self._enter(entry)

    def gap(self, cycles):
        pkt = self.packet
        if pkt is None or pkt["dropped"]:
            return
        desc = pkt["entry"].desc
        timeout = desc.timeout
        if not timeout:
            return
        if desc.beam_mode:
            quiet, certain = beam_gap_bounds(timeout)
            if quiet < cycles < certain:
                raise ValueError(f"a beam-mode gap of {cycles} cycles against TIMEOUT "
                                 f"{timeout} has no defined outcome, use at most {quiet} "
                                 f"or at least {certain}")
        if cycles >= timeout:
            self._drop(STATUS_TIMEOUT)

    def beat(self, data, tuser, tlast):
        """One accepted beat; the source numbers packets by their TLAST beats."""
        self._beat(data, tuser, tlast)
        if tlast:
            self.tlast_count += 1

    def _beat(self, data, tuser, tlast):
        stream = tuser & 0xF
        symbol = (tuser >> 4) & 0xF
        tag = (tuser >> 8) & 0xFF
        exponent = (tuser >> 16) & 0xF
        port_high = (tuser >> 20) & 0x3
        ctx = (tuser >> 22) & 0x3
        pkt = self.packet
        if pkt is not None and (tag != pkt["tag"] or ctx != pkt["ctx"]):
            if not pkt["dropped"]:
                self._drop(STATUS_TRUNCATED)
            pkt = None
        if pkt is None:
            self._start_packet(tag, ctx)
            pkt = self.packet
        if pkt["dropped"]:
            if tlast:
                self.packet = None
            return
        entry = pkt["entry"]
        desc = entry.desc
        beam = desc.beam_mode
        if beam:
            stream |= port_high << 4
        parts, wexp, saturated = store_beat(data, exponent)
        if saturated:
            entry.sat_beats = min(entry.sat_beats + 1, SAT_COUNT_MAX)
        total_rows = desc.row_count
        row = pkt["row"]
        status = 0
        # A beat after the last row is an overrun whatever its row, because
        # every row in range would otherwise be a duplicate.
        if row is None and len(entry.rows) == total_rows:
            status = STATUS_OVERRUN
        elif stream >= (desc.ports if beam else desc.streams) or symbol >= desc.symbols:
            status = STATUS_ROW_RANGE
        elif row is not None and (row[0], row[1]) != (stream, symbol):
            status = STATUS_ROW_LENGTH
        elif row is None and tlast and desc.row_beats > 1:
            status = STATUS_ROW_LENGTH
        elif row is None and (stream, symbol) in entry.rows:
            status = STATUS_ROW_DUP
        if status == 0:
            if row is None:
                row = [stream, symbol]
                entry.rows[(stream, symbol)] = []
            words = entry.rows[(stream, symbol)]
            if beam:
                words.append((data, exponent))
            else:
                parts, wexp, _ = store_beat(data, exponent, fit_lanes(desc, len(words)))
                words.append((parts, wexp))
            done = len(words) == desc.row_beats
            if tlast and not done:
                status = STATUS_ROW_LENGTH
            elif tlast and len(entry.rows) < total_rows:
                status = STATUS_ROWS_MISSING
            pkt["row"] = None if done else row
        if status:
            self._drop(status)
            if tlast:
                self.packet = None
            return
        if tlast:
            entry.state = "complete"
            entry.last_packet = self.tlast_count
            if beam:
                # rows were opened in arrival order, which the dict keeps
                entry.result = process_beam_packet(desc, entry.weights, list(entry.rows.items()))
            else:
                entry.result = process_occasion(desc, entry.rows)
            entry.result.sat_beats = entry.sat_beats
            if entry.sat_beats:
                entry.result.flags |= FLAG_INPUT_SAT
            entry.rows = None
            self.packet = None
            self._enter(entry)

    # reports

    def reports(self):
        """Records of every entry that can be reported, in push order; None while pending."""
        out = []
        for e in self.entries:
            if e.ended:
                continue
            if e.result is None:
                out.append((e, None))
            else:
                out.append((e, report_records(e.result, e.desc.tag, e.seq)))
        return out

    def timeline(self):
        """Entries in push order with ("reset", ctx) where a context reset falls."""
        marks = {}
        for position, ctx in self.resets:
            marks.setdefault(position, []).append(ctx)
        out = []
        for index, e in enumerate(self.entries):
            out.extend(("reset", ctx) for ctx in marks.get(index, []))
            out.append(("entry", e))
        out.extend(("reset", ctx) for ctx in marks.get(len(self.entries), []))
        return out

    def commit_order(self, ctx_set=None):
        """Entries of the given contexts in the order in which the writer commits them.

        With every ring of those contexts enabled, not halted and with room, the
        writer follows the processing order (section 5.3 of the specification).
        """
        chosen = [e for e in self.entries if not e.ended and e.order is not None
                  and (ctx_set is None or e.ctx in ctx_set)]
        return sorted(chosen, key=lambda e: e.order)


# ----------------------------------------------------------------------------
# Report writer service rule
# ----------------------------------------------------------------------------


class ReportWriter:
    """Which complete report the writer takes next, at the level of whole reports.

    Reports are offered in the processing order as they complete. Whenever
    the writer holds no report it takes, among the reports that are the
    oldest uncommitted report of their context and whose ring is enabled,
    not halted and has room, the one that entered the processing order
    first. Room follows the producer and consumer indices of each ring.
    """

    def __init__(self, num_contexts=None):
        num_contexts = num_contexts or NUM_CONTEXTS
        self.pending = [[] for _ in range(num_contexts)]
        self.size = [0] * num_contexts
        self.prod = [0] * num_contexts
        self.cons = [0] * num_contexts
        self.enable = [0] * num_contexts
        self.halted = [0] * num_contexts

    def open_ring(self, ctx, size):
        self.size[ctx] = size
        self.prod[ctx] = 0
        self.cons[ctx] = 0
        self.enable[ctx] = 1
        self.halted[ctx] = 0

    def offer(self, ctx, order, length, name=None):
        """A report of the context is complete in the store."""
        self.pending[ctx].append((order, length, name))

    def room(self, ctx):
        return (self.cons[ctx] - self.prod[ctx] - 1) % self.size[ctx]

    def eligible(self, ctx):
        if not self.pending[ctx] or not self.enable[ctx] or self.halted[ctx]:
            return False
        return self.room(ctx) >= self.pending[ctx][0][1]

    def take(self):
        """Write and commit the next report; return (ctx, order, name) or None."""
        ready = [ctx for ctx in range(len(self.pending)) if self.eligible(ctx)]
        if not ready:
            return None
        ctx = min(ready, key=lambda c: self.pending[c][0][0])
        order, length, name = self.pending[ctx].pop(0)
        self.prod[ctx] = (self.prod[ctx] + length) % self.size[ctx]
        return ctx, order, name

    def consume(self, ctx, records=None):
        """The host frees records of the ring, all of them by default."""
        if records is None:
            self.cons[ctx] = self.prod[ctx]
        else:
            self.cons[ctx] = (self.cons[ctx] + records) % self.size[ctx]

    def drain(self):
        out = []
        while True:
            step = self.take()
            if step is None:
                return out
            out.append(step)

    def reset_context(self, ctx):
        """Context reset: the reports of the context are dropped and its ring disabled."""
        self.pending[ctx] = []
        self.enable[ctx] = 0
        self.halted[ctx] = 0
        self.prod[ctx] = 0
        self.cons[ctx] = 0
