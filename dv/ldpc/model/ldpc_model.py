"""Transaction-level model of the LDPC decoder with its HARQ buffer.

The fixed-point path is bit exact with the interface specification. The
floating-point decoder beside it runs the same schedule, scale and stop rule
without quantization and is the reference of the accuracy run.
"""

from dataclasses import dataclass, replace
from functools import lru_cache

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _load_basegraph

STATUS_PASS = 0
STATUS_FAIL = 1
STATUS_BAD = 2
STATUS_LENGTH = 3

MODE_NEW = 0
MODE_COMBINE = 1

INFO_COLS = {1: 22, 2: 10}
CODE_COLS = {1: 66, 2: 50}
LAYERS_MAX = {1: 46, 2: 42}
K0_FACTORS = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
CRC_LENGTHS = (0, 16, 24, 24)
CRC_NAMES = (None, "16", "24A", "24B")

E_MAX = 131064
HARQ_WORDS = 8192
HARQ_LANES = 32
LLR_W = 6
HARQ_MAX = 31
APP_MAX = 127
MSG_W = 6

# descriptor fields as (name, beat, lsb, width)
FIELDS = (
    ("tag", 0, 0, 16),
    ("bg2", 0, 16, 1),
    ("mode", 0, 17, 1),
    ("rv", 0, 18, 2),
    ("crc", 0, 20, 2),
    ("qm", 0, 22, 4),
    ("z", 0, 26, 9),
    ("kp", 0, 35, 14),
    ("ncb", 0, 49, 15),
    ("e", 1, 0, 17),
    ("layers", 1, 17, 6),
    ("iter_max", 1, 23, 6),
    ("region", 1, 32, 16),
)


@dataclass(frozen=True)
class Descriptor:
    tag: int
    bg: int
    z: int
    kp: int
    crc: int
    qm: int
    e: int
    rv: int
    ncb: int
    layers: int
    iter_max: int
    region: int
    mode: int

    def fields(self):
        values = self.__dict__.copy()
        values["bg2"] = self.bg - 1
        return values

    def job_beats(self):
        words = [0, 0]
        values = self.fields()
        for name, beat, lsb, width in FIELDS:
            value = values[name]
            if not 0 <= value < 1 << width:
                raise ValueError(f"{name} = {value} does not fit {width} bits")
            words[beat] |= value << lsb
        return words

    def with_fields(self, **changes):
        return replace(self, **changes)


@dataclass(frozen=True)
class Code:
    """Values derived from a descriptor."""

    bg: int
    z: int
    kp: int
    ncb: int
    kb: int
    k: int
    n: int
    words_per_col: int
    region_words: int
    fill_start: int
    fill_end: int

    @property
    def fillers(self):
        return self.fill_end - self.fill_start


def derive(desc):
    kb = INFO_COLS[desc.bg]
    k = kb * desc.z
    words = -(-desc.z // HARQ_LANES)
    return Code(
        bg=desc.bg,
        z=desc.z,
        kp=desc.kp,
        ncb=desc.ncb,
        kb=kb,
        k=k,
        n=CODE_COLS[desc.bg] * desc.z,
        words_per_col=words,
        region_words=-(-desc.ncb // desc.z) * words,
        fill_start=max(desc.kp - 2 * desc.z, 0),
        fill_end=k - 2 * desc.z,
    )


def set_index(z):
    for index, sizes in enumerate(getZarray()):
        if z in sizes:
            return index
    return None


def lifting_sizes():
    return sorted(z for sizes in getZarray() for z in sizes)


def reject_reasons(desc, lanes=384, harq_words=HARQ_WORDS):
    """Every rejection rule that the descriptor breaks, empty when it is accepted."""
    reasons = []
    if desc.bg not in (1, 2):
        raise ValueError("bg is 1 or 2")
    crc_length = CRC_LENGTHS[desc.crc]
    if set_index(desc.z) is None or desc.z > lanes:
        reasons.append("z")
    if desc.qm not in (2, 4, 6, 8):
        reasons.append("qm")
    if desc.e == 0 or desc.e > E_MAX or (desc.qm != 0 and desc.e % desc.qm != 0):
        reasons.append("e")
    if not 4 <= desc.layers <= LAYERS_MAX[desc.bg]:
        reasons.append("layers")
    if desc.iter_max == 0:
        reasons.append("iter_max")
    if desc.kp <= crc_length:
        reasons.append("kp_small")
    if desc.z == 0:
        return reasons
    code = derive(desc)
    if desc.kp > code.k:
        reasons.append("kp_large")
    if desc.ncb <= code.fill_end or desc.ncb > code.n or desc.ncb - code.fillers < 32:
        reasons.append("ncb")
    if desc.region + code.region_words > harq_words:
        reasons.append("region")
    return reasons


# base graph


@lru_cache(maxsize=None)
def base_graph(bg, set_index):
    """Layers of the base graph as lists of (column, shift) in column order."""
    matrix = _load_basegraph(set_index, bg)
    layers = []
    for row in range(matrix.shape[0]):
        cols = np.flatnonzero(matrix[row] >= 0)
        layers.append(tuple((int(c), int(matrix[row, c])) for c in cols))
    return tuple(layers)


@lru_cache(maxsize=None)
def layer_indices(bg, z, layers):
    """Flat CB bit index of each edge and lifted row, one (degree, Z) array per layer."""
    rows = np.arange(z)
    result = []
    for edges in base_graph(bg, set_index(z))[:layers]:
        index = np.array([c * z + (rows + shift % z) % z for c, shift in edges])
        result.append(index)
    return tuple(result)


# rate recovery


def k0(desc):
    factor = K0_FACTORS[desc.bg][desc.rv]
    return (factor * desc.ncb // CODE_COLS[desc.bg] // desc.z) * desc.z


def e_positions(desc):
    """Circular-buffer position of every e-index."""
    code = derive(desc)
    start = k0(desc)
    start_free = start - min(max(start - code.fill_start, 0), code.fillers)
    free = (start_free + np.arange(desc.e)) % (desc.ncb - code.fillers)
    return np.where(free >= code.fill_start, free + code.fillers, free)


def soft_positions(desc):
    """Circular-buffer position of every received soft bit, in arrival order."""
    t = np.arange(desc.e)
    row = t % desc.qm
    j = row * (desc.e // desc.qm) + t // desc.qm
    return e_positions(desc)[j]


@lru_cache(maxsize=64)
def combine_plan(desc_key):
    """Order and passes of the saturating additions of one transmission.

    The soft bits are sorted into the order in which their rows leave the
    transposition of 32-symbol blocks. Pass n adds the n-th hit of every
    position, so a position hit twice is added in that order.
    """
    desc = desc_key
    t = np.arange(desc.e)
    symbol = t // desc.qm
    order = np.lexsort((symbol, t % desc.qm, symbol // 32))
    positions = soft_positions(desc)[order]
    sort = np.argsort(positions, kind="stable")
    sorted_positions = positions[sort]
    run_start = np.r_[True, sorted_positions[1:] != sorted_positions[:-1]]
    run_index = np.maximum.accumulate(np.where(run_start, np.arange(desc.e), 0))
    hit = np.empty(desc.e, dtype=np.int64)
    hit[sort] = np.arange(desc.e) - run_index
    passes = []
    for n in range(int(hit.max()) + 1):
        select = np.flatnonzero(hit == n)
        passes.append((order[select], positions[select]))
    return tuple(passes)


def plan_key(desc):
    return Descriptor(0, desc.bg, desc.z, desc.kp, 0, desc.qm, desc.e, desc.rv, desc.ncb, 4, 1, 0, 0)


def combine(values, soft, desc, saturate=True):
    """Add a transmission to circular-buffer values of shape (frames, positions)."""
    values = values.copy()
    for arrival, positions in combine_plan(plan_key(desc)):
        total = values[:, positions] + soft[:, arrival]
        if saturate:
            total = np.clip(total, -HARQ_MAX, HARQ_MAX)
        values[:, positions] = total
    return values


def position_words(desc, positions):
    """Region word and lane of circular-buffer positions."""
    column = positions // desc.z
    lane = positions % desc.z
    return column * derive(desc).words_per_col + lane // HARQ_LANES, lane % HARQ_LANES


@lru_cache(maxsize=64)
def region_layout(z, ncb):
    """Region word and lane of every position of the region's columns."""
    desc = Descriptor(0, 1, z, 0, 0, 2, 2, 0, ncb, 4, 1, 0, 0)
    return position_words(desc, np.arange(-(-ncb // z) * z))


# load and decode


def load(values, desc, filler=APP_MAX):
    """APP values of the columns of the decoded layers from circular-buffer values."""
    code = derive(desc)
    frames = values.shape[0]
    cols = code.kb + desc.layers
    x = np.arange(cols * desc.z)
    app = np.zeros((frames, cols * desc.z), dtype=values.dtype)
    position = x - 2 * desc.z
    inside = (position >= 0) & (position < desc.ncb)
    app[:, inside] = values[:, position[inside]]
    app[:, (x >= desc.kp) & (x < code.k)] = filler
    return app


def decode(app, bg, z, layers, iter_max, msg_w=MSG_W):
    """Layered normalized min-sum over a batch of frames.

    msg_w None runs the floating-point decoder. Returns the final APP values,
    the iterations run and whether the stop rule held, per frame.
    """
    fixed = msg_w is not None
    indices = layer_indices(bg, z, layers)
    frames = app.shape[0]
    dtype = np.int16 if fixed else np.float64
    cap = (1 << msg_w) - 1 if fixed else 1e300
    out_app = np.array(app, dtype=dtype)
    out_iterations = np.zeros(frames, dtype=np.int64)
    out_stop = np.zeros(frames, dtype=bool)

    # frames last, so the reductions over the edges of a layer run on whole rows.
    # Selections are done by arithmetic because np.where on random conditions is slow.
    work = np.ascontiguousarray(out_app.T)
    active = np.arange(frames)
    c2v = [np.zeros(index.shape + (frames,), dtype=dtype) for index in indices]
    for iteration in range(1, iter_max + 1):
        clean = np.ones(len(active), dtype=bool)
        for layer, index in enumerate(indices):
            read = work[index]
            v2c = read - c2v[layer]
            if fixed:
                np.clip(v2c, -APP_MAX, APP_MAX, out=v2c)
                magnitude = np.clip(np.abs(v2c), 0, cap)
            else:
                magnitude = np.abs(v2c)
            negative = v2c < 0

            # the first of equal minima holds the index
            min1 = magnitude.min(axis=0)
            equal = magnitude == min1
            is_first = equal.copy()
            seen = equal[0].copy()
            for edge in range(1, len(index)):
                is_first[edge] &= ~seen
                seen |= equal[edge]
            min2 = (magnitude + is_first * (cap - magnitude)).min(axis=0)
            chosen = min1 + is_first * (min2 - min1)
            scaled = (3 * chosen) >> 2 if fixed else 0.75 * chosen
            flip = negative ^ np.logical_xor.reduce(negative, axis=0)
            if fixed:
                flip = flip.astype(dtype)
                new_c2v = (scaled ^ -flip) + flip
            else:
                new_c2v = scaled * (1 - 2 * flip.astype(np.int8))

            update = v2c + new_c2v
            if fixed:
                np.clip(update, -APP_MAX, APP_MAX, out=update)
            hard = read < 0
            parity = np.logical_xor.reduce(hard, axis=0).any(axis=0)
            changed = np.logical_or.reduce(hard ^ (update < 0), axis=0).any(axis=0)
            clean &= ~parity & ~changed
            work[index] = update
            c2v[layer] = new_c2v

        done = clean | (iteration == iter_max)
        if done.any():
            finished = active[done]
            out_app[finished] = work[:, done].T
            out_iterations[finished] = iteration
            out_stop[finished] = clean[done]
            keep = ~done
            active = active[keep]
            work = np.ascontiguousarray(work[:, keep])
            c2v = [np.ascontiguousarray(values[..., keep]) for values in c2v]
        if len(active) == 0:
            break
    return out_app, out_iterations, out_stop


# CRC


@lru_cache(maxsize=None)
def crc_polynomial(crc):
    """Generator polynomial without its top term, as py3gpp's nrCRCEncode appends it to a single 1 bit."""
    parity = nrCRCEncode(np.array([1]), CRC_NAMES[crc])[1:, 0]
    return int("".join(str(int(bit)) for bit in parity), 2)


@lru_cache(maxsize=None)
def crc_matrix(crc, length):
    """Remainder bits of each message bit, so remainder = bits @ matrix mod 2."""
    width = CRC_LENGTHS[crc]
    poly = crc_polynomial(crc)
    rows = np.zeros((length, width), dtype=np.int64)
    register = 1
    for index in range(length - 1, -1, -1):
        # register holds x^(width + length - 1 - index) mod g
        shifted = register
        for _ in range(width):
            top = shifted >> (width - 1) & 1
            shifted = ((shifted << 1) & ((1 << width) - 1)) ^ (poly if top else 0)
        rows[index] = [(shifted >> (width - 1 - b)) & 1 for b in range(width)]
        register = (register << 1) ^ (poly if register >> (width - 1) & 1 else 0)
        register &= (1 << width) - 1
    return rows


def crc_remainder(bits, crc):
    """Remainder of the CRC division of each row of bits, as in py3gpp's nrCRCEncode."""
    matrix = crc_matrix(crc, bits.shape[-1])
    return (bits.astype(np.int64) @ matrix) % 2


# code block results


def decode_cb(values, desc, msg_w=MSG_W):
    """Status, iterations and payload of a batch of CBs from circular-buffer values."""
    fixed = msg_w is not None
    app = load(values, desc, APP_MAX if fixed else 1e9)
    app, iterations, stop = decode(app, desc.bg, desc.z, desc.layers, desc.iter_max, msg_w)
    bits = (app[:, : desc.kp] < 0).astype(np.uint8)
    crc_ok = np.ones(len(bits), dtype=bool)
    if desc.crc:
        crc_ok = ~crc_remainder(bits, desc.crc).any(axis=1)
    status = np.where(stop & crc_ok, STATUS_PASS, STATUS_FAIL)
    payload = bits[:, : desc.kp - CRC_LENGTHS[desc.crc]]
    return status, iterations, payload


def payload_words(bits):
    padded = np.zeros(-(-len(bits) // 64) * 64, dtype=np.uint8)
    padded[: len(bits)] = bits
    return [int(word) for word in np.packbits(padded, bitorder="little").view("<u8")]


@dataclass
class Result:
    """Result of a CB, with its region's HARQ words after its combine (None when it left them untouched or undefined)."""

    tag: int
    status: int
    iterations: int = 0
    length: int = 0
    payload: np.ndarray = None
    region: np.ndarray = None

    def words(self):
        return [] if self.payload is None else payload_words(self.payload)


class Harq:
    """HARQ buffer contents with a defined flag per word."""

    def __init__(self, words=HARQ_WORDS):
        self.values = np.zeros((words, HARQ_LANES), dtype=np.int8)
        self.defined = np.zeros(words, dtype=bool)

    def read_positions(self, desc):
        word, lane = region_layout(desc.z, desc.ncb)
        words = desc.region + np.arange(derive(desc).region_words)
        return self.values[desc.region + word, lane], self.defined[words].all()

    def write_positions(self, desc, values, mode):
        code = derive(desc)
        words = desc.region + np.arange(code.region_words)
        if mode == MODE_NEW:
            self.values[words] = 0
            self.defined[words] = True
        word, lane = region_layout(desc.z, desc.ncb)
        self.values[desc.region + word, lane] = values

    def undefine(self, desc):
        self.defined[desc.region + np.arange(derive(desc).region_words)] = False

    @staticmethod
    def word_hex(values):
        word = 0
        for lane, value in enumerate(values):
            word |= (int(value) & ((1 << LLR_W) - 1)) << (LLR_W * lane)
        return f"{word:048x}"


def combine_cb(harq, desc, soft, beats, lanes=384):
    """Descriptor check, length check and combining of one CB into its region.

    Returns the result of a CB that is not decoded, else the circular-buffer
    values to decode. Raises when a combine reads an undefined word.
    """
    if reject_reasons(desc, lanes, len(harq.defined)):
        return Result(desc.tag, STATUS_BAD), None
    if beats != -(-desc.e // 8):
        harq.undefine(desc)
        return Result(desc.tag, STATUS_LENGTH), None

    stored, defined = harq.read_positions(desc)
    if desc.mode == MODE_NEW:
        stored = np.zeros_like(stored)
    elif not defined:
        raise ValueError(f"CB {desc.tag} combines into undefined HARQ words")
    values = combine(stored[None, :].astype(np.int16), np.asarray(soft, np.int16)[None, :], desc)[0]
    harq.write_positions(desc, values, desc.mode)
    return None, values


def region_words(harq, desc):
    return harq.values[desc.region + np.arange(derive(desc).region_words)].copy()


def decode_key(desc):
    return (desc.bg, desc.z, desc.kp, desc.crc, desc.ncb, desc.layers, desc.iter_max)


def run_cb(harq, desc, soft, beats, lanes=384, msg_w=MSG_W):
    """One descriptor with its packet on a HARQ state; soft holds E soft bits when beats is right."""
    results, _ = run_stream([(desc, soft, beats)], harq, lanes, msg_w)
    return results[0]


def run_stream(transactions, harq=None, lanes=384, msg_w=MSG_W, batch=32):
    """CBs in order on one HARQ state, as the block runs them.

    transactions is a list of (descriptor, soft bits, beats); beats is 0 for a
    descriptor without a packet. Decoding never touches the HARQ buffer, so the
    CBs are combined in order first and then decoded in batches of equal codes.
    """
    harq = harq or Harq()
    results = []
    regions = []
    pending = {}
    for index, (desc, soft, beats) in enumerate(transactions):
        result, values = combine_cb(harq, desc, soft, beats, lanes)
        results.append(result)
        regions.append(None if result else region_words(harq, desc))
        if result is None:
            pending.setdefault(decode_key(desc), []).append((index, desc, values))

    for group in pending.values():
        for start in range(0, len(group), batch):
            chunk = group[start : start + batch]
            values = np.stack([values for _, _, values in chunk])
            status, iterations, payload = decode_cb(values, chunk[0][1], msg_w)
            for row, (index, desc, _) in enumerate(chunk):
                length = desc.kp - CRC_LENGTHS[desc.crc]
                results[index] = Result(desc.tag, int(status[row]), int(iterations[row]), length, payload[row], regions[index])
    return results, harq
