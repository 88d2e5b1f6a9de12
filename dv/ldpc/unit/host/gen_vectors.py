#!/usr/bin/env python3
"""Write descriptors and their expected setup values for the sop_ldpc_host unit testbench."""

import argparse
import random

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

E_MAX = 131064
HARQ_WORDS = 8192
QM_LIST = (2, 4, 6, 8)
CRC_BITS = (0, 16, 24, 24)
MODULATION = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
K0_FACTOR = {0: (0, 17, 33, 56), 1: (0, 13, 25, 43)}
ROWS = 8

CONTROLS = ("length_error", "load_delay", "decode_delay", "status", "iterations", "combine_delay",
            "expect")
NO_CHECK = 0
MUST_WAIT = 1
NO_WAIT = 2


def lifting_set(z):
    for index, sizes in enumerate(getZarray()):
        if z in sizes:
            return index
    return None


def kb_of(bg2):
    return 10 if bg2 else 22


def n_of(bg2, z):
    return (50 if bg2 else 66) * z


def ceil_div(a, b):
    return -(-a // b)


class Descriptor:
    def __init__(self, **fields):
        self.tag = 0
        self.bg2 = 0
        self.mode = 0
        self.rv = 0
        self.crc = 0
        self.qm = 2
        self.z = 2
        self.kp = 1
        self.ncb = 0
        self.e = 0
        self.layers = 4
        self.iter_max = 1
        self.region = 0
        self.spare0 = 0
        self.spare1 = 0
        self.__dict__.update(fields)

    def beats(self):
        beat0 = (self.tag | self.bg2 << 16 | self.mode << 17 | self.rv << 18 | self.crc << 20
                 | self.qm << 22 | self.z << 26 | self.kp << 35 | self.ncb << 49)
        beat1 = (self.e | self.layers << 17 | self.iter_max << 23 | self.spare0 << 29
                 | self.region << 32 | self.spare1 << 48)
        assert beat0 < 1 << 64 and beat1 < 1 << 64
        return beat0, beat1


def derived(d):
    kb = kb_of(d.bg2)
    k = kb * d.z
    n = n_of(d.bg2, d.z)
    fill_start = max(d.kp - 2 * d.z, 0)
    fill_end = k - 2 * d.z
    words = ceil_div(d.z, 32)
    size = ceil_div(d.ncb, d.z) * words if d.z else 0
    return k, n, fill_start, fill_end, words, size


def rejected(d, lanes, harq_words):
    k, n, fill_start, fill_end, _, size = derived(d)
    layers_max = 42 if d.bg2 else 46
    rules = [
        lifting_set(d.z) is None or d.z > lanes,
        d.kp > k,
        d.kp <= CRC_BITS[d.crc],
        d.qm not in QM_LIST,
        d.e == 0 or d.e > E_MAX or (d.qm in QM_LIST and d.e % d.qm != 0),
        d.ncb <= fill_end or d.ncb > n or d.ncb - (fill_end - fill_start) < 32,
        d.layers < 4 or d.layers > layers_max,
        d.iter_max == 0,
        d.region + size > harq_words,
    ]
    return any(rules)


def row_starts(d):
    """Circular-buffer position of e-index r * E/Qm, by walking the buffer.

    Where Ncb equals N the walk is checked against py3gpp's own bit selection.
    """
    _, n, fill_start, fill_end, _, _ = derived(d)
    k0 = (K0_FACTOR[d.bg2][d.rv] * d.ncb // n) * d.z
    usable = [p for p in range(d.ncb) if not fill_start <= p < fill_end]
    first = next((i for i, p in enumerate(usable) if p >= k0), 0)
    row_len = d.e // d.qm
    starts = [usable[(first + r * row_len) % len(usable)] for r in range(d.qm)]
    if d.ncb == n:
        starts_py3gpp = py3gpp_row_starts(d, n, fill_start, fill_end)
        assert starts == starts_py3gpp, (vars(d), starts, starts_py3gpp)
    return starts


def py3gpp_row_starts(d, n, fill_start, fill_end):
    """py3gpp selects bits from a codeword, so a codeword of position numbers gives the map."""
    codeword = np.arange(n)
    codeword[fill_start:fill_end] = -1
    selected = nrRateMatchLDPC(codeword[:, None], d.e, d.rv, MODULATION[d.qm], 1)
    # after the bit interleaver soft bit t = r is the first e-index of row r
    return [int(selected[r]) for r in range(d.qm)]


def vector_line(d, lanes, harq_words, control):
    beat0, beat1 = d.beats()
    bad = rejected(d, lanes, harq_words)
    packet = int(d.e != 0)
    fields = [f"{beat0:016x}", f"{beat1:016x}", int(bad), packet]
    fields += [control[name] for name in CONTROLS]
    if bad:
        fields += [0] * (11 + 3 * ROWS + 15)
        return " ".join(str(f) for f in fields)
    k, _, fill_start, fill_end, words, size = derived(d)
    starts = row_starts(d) + [0] * (ROWS - d.qm)
    fields += [d.qm, d.e, ceil_div(d.e, 8), d.e // d.qm, d.z, words, d.ncb, fill_start, fill_end,
               fill_end // d.z, fill_end % d.z]
    fields += starts
    fields += [p // d.z for p in starts]
    fields += [p % d.z for p in starts]
    fields += [d.region, size, kb_of(d.bg2) + d.layers, d.kp, k, d.bg2, lifting_set(d.z),
               d.layers, d.iter_max, ceil_div(d.kp, d.z), d.crc, d.kp - CRC_BITS[d.crc],
               d.mode, d.tag, fill_end - fill_start]
    return " ".join(str(f) for f in fields)


class Writer:
    def __init__(self, rng, lanes, harq_words):
        self.rng = rng
        self.lanes = lanes
        self.harq_words = harq_words
        self.tag = 0
        self.lines = []
        self.phase = []

    def control(self, d, **overrides):
        iterations = self.rng.randint(1, max(1, d.iter_max)) if d.iter_max else 1
        control = {
            "length_error": 0,
            "load_delay": self.rng.randint(1, 40),
            "decode_delay": self.rng.randint(1, 60),
            "status": self.rng.randint(0, 1),
            "iterations": min(iterations, 63),
            "combine_delay": self.rng.randint(1, 30),
            "expect": NO_CHECK,
        }
        control.update(overrides)
        return control

    def add(self, d, **overrides):
        d.tag = self.tag
        self.tag = (self.tag + 1) & 0xFFFF
        d.spare0 = self.rng.randrange(8)
        d.spare1 = self.rng.randrange(1 << 16)
        self.phase.append(vector_line(d, self.lanes, self.harq_words, self.control(d, **overrides)))

    def end_phase(self, name):
        self.lines.append(f"phase {name} {len(self.phase)}")
        self.lines += self.phase
        self.phase = []


def sizes_up_to(lanes):
    return sorted(z for sizes in getZarray() for z in sizes if z <= lanes)


def random_good(rng, lanes, harq_words, z=None, bg2=None, long_e=False):
    """A valid descriptor with random fields."""
    bg2 = rng.randint(0, 1) if bg2 is None else bg2
    z = rng.choice(sizes_up_to(lanes)) if z is None else z
    crc = rng.randrange(4)
    k = kb_of(bg2) * z
    n = n_of(bg2, z)
    kp = rng.randint(CRC_BITS[crc] + 1, k) if CRC_BITS[crc] < k else k
    if CRC_BITS[crc] >= k:
        crc = 0
        kp = rng.randint(1, k)
    fill_end = k - 2 * z
    ncb = n if rng.random() < 0.5 else rng.randint(fill_end + 1, n)
    qm = rng.choice(QM_LIST)
    fillers = fill_end - max(kp - 2 * z, 0)
    span = ncb - fillers
    e_top = min(E_MAX, 3 * span + 64) if long_e else min(E_MAX, span)
    e = qm * rng.randint(1, max(1, e_top // qm))
    d = Descriptor(bg2=bg2, mode=rng.randint(0, 1), rv=rng.randrange(4), crc=crc, qm=qm, z=z,
                   kp=kp, ncb=ncb, e=e, layers=rng.randint(4, 42 if bg2 else 46),
                   iter_max=rng.randint(1, 63))
    size = derived(d)[5]
    d.region = rng.randint(0, harq_words - size)
    return d


def phase_derived(w, rng):
    """Random and corner descriptors, every value of the setup checked."""
    lanes = w.lanes
    top = sizes_up_to(lanes)[-1]
    for _ in range(40):
        w.add(random_good(rng, lanes, w.harq_words, long_e=rng.random() < 0.4))

    # every rv with k0 inside the fillers, E above Ncb - F, Ncb below N
    for bg2 in (0, 1):
        for rv in range(4):
            z = rng.choice([s for s in sizes_up_to(lanes) if s >= 8])
            k = kb_of(bg2) * z
            n = n_of(bg2, z)
            kp = (8 if bg2 else 19) * z - 3
            ncb = n if rv < 2 else n - rng.randrange(1, 3 * z)
            fillers = k - 2 * z - (kp - 2 * z)
            for qm in QM_LIST:
                e = qm * ((ncb - fillers) * 2 // qm + rng.randrange(1, 40))
                w.add(Descriptor(bg2=bg2, rv=rv, crc=1, qm=qm, z=z, kp=kp, ncb=ncb,
                                 e=min(e, E_MAX - E_MAX % qm), layers=4, iter_max=8,
                                 region=rng.randrange(0, 100)))

    # row length many times the buffer, smallest Z
    for qm in QM_LIST:
        for bg2 in (0, 1):
            k = kb_of(bg2) * 2
            d = Descriptor(bg2=bg2, rv=rng.randrange(4), crc=0, qm=qm, z=2, kp=1, ncb=k - 4 + 1,
                           e=E_MAX - E_MAX % qm, layers=42 if bg2 else 46, iter_max=63)
            d.region = w.harq_words - derived(d)[5]
            w.add(d)

    # largest values: Z at the top, no fillers, Ncb = N, full E, last region word
    for bg2 in (0, 1):
        k = kb_of(bg2) * top
        d = Descriptor(bg2=bg2, rv=3, crc=2, qm=8, z=top, kp=k, ncb=n_of(bg2, top), e=E_MAX,
                       layers=42 if bg2 else 46, iter_max=63)
        d.region = w.harq_words - derived(d)[5]
        w.add(d)
        d = Descriptor(bg2=bg2, rv=1, crc=3, qm=6, z=top, kp=25, ncb=k - 2 * top + 1, e=6,
                       layers=4, iter_max=1, region=0)
        w.add(d)
    w.end_phase("derived")


def phase_reject(w, rng):
    """Each rejection rule alone, between good descriptors, with length errors mixed in."""
    lanes = w.lanes
    base = dict(bg2=0, rv=0, crc=1, qm=4, z=16, kp=300, ncb=66 * 16, e=400, layers=10,
                iter_max=5, region=100)

    def good():
        w.add(random_good(rng, lanes, w.harq_words), length_error=rng.randint(0, 1))

    bad_fields = []
    for z in (0, 1, 17, 19, 31, 400, 511):
        bad_fields.append(dict(z=z))
    over = [s for s in sizes_up_to(384) if s > lanes]
    if over:
        bad_fields.append(dict(z=over[0], kp=20, ncb=66 * over[0]))
        bad_fields.append(dict(z=over[-1], kp=20, ncb=66 * over[-1]))
    bad_fields += [dict(kp=22 * 16 + 1), dict(bg2=1, kp=10 * 16 + 1, ncb=50 * 16),
                   dict(kp=16, crc=1), dict(kp=24, crc=2), dict(kp=24, crc=3), dict(kp=0, crc=0)]
    for qm in (0, 1, 3, 5, 7, 9, 15):
        bad_fields.append(dict(qm=qm, e=qm * 40 if qm else 40))
    bad_fields += [dict(e=0), dict(e=0, qm=3), dict(e=131068, qm=4), dict(e=131070, qm=2),
                   dict(e=131071, qm=2), dict(e=402, qm=4), dict(e=100, qm=6), dict(e=12, qm=8),
                   dict(e=3, qm=2)]
    bad_fields += [dict(ncb=20 * 16), dict(ncb=20 * 16 - 5), dict(ncb=66 * 16 + 1),
                   dict(bg2=1, kp=100, ncb=8 * 16), dict(bg2=1, kp=100, ncb=50 * 16 + 1)]
    bad_fields += [dict(layers=3), dict(layers=0), dict(layers=47), dict(layers=63),
                   dict(bg2=1, kp=100, ncb=50 * 16, layers=43)]
    bad_fields += [dict(iter_max=0)]
    size16 = ceil_div(66 * 16, 16) * 1
    bad_fields += [dict(region=w.harq_words - size16 + 1), dict(region=65535),
                   dict(region=w.harq_words)]
    rng.shuffle(bad_fields)

    # accepted edges of the same rules
    edges = [dict(layers=4), dict(layers=46), dict(bg2=1, kp=100, ncb=50 * 16, layers=42),
             dict(ncb=20 * 16 + 1), dict(kp=22 * 16), dict(kp=17, crc=1), dict(kp=25, crc=2),
             dict(e=E_MAX, qm=8), dict(e=E_MAX, qm=6), dict(iter_max=63),
             dict(region=w.harq_words - size16)]

    for fields in bad_fields:
        good()
        merged = dict(base)
        merged.update(fields)
        d = Descriptor(**merged)
        assert rejected(d, lanes, w.harq_words), fields
        w.add(d, length_error=rng.randint(0, 1))
    for fields in edges:
        merged = dict(base)
        merged.update(fields)
        d = Descriptor(**merged)
        assert not rejected(d, lanes, w.harq_words), fields
        w.add(d, length_error=rng.randint(0, 1) if rng.random() < 0.3 else 0)
    w.end_phase("reject")


def phase_overlap(w, rng):
    """Loads and combines into overlapping or neighbouring regions, and errors that never load."""
    z = 16 if w.lanes >= 16 else 8
    size = ceil_div(66 * z, z) * ceil_div(z, 32)
    common = dict(bg2=0, rv=0, crc=0, qm=2, z=z, kp=22 * z, ncb=66 * z, e=64, layers=4,
                  iter_max=4)
    slow = dict(load_delay=900, decode_delay=20, combine_delay=20)
    fast = dict(combine_delay=20)
    # a combine into the last word of a loading region waits for the load
    w.add(Descriptor(region=1000, **common), **slow)
    w.add(Descriptor(region=1000 + size - 1, **common), expect=MUST_WAIT, **fast)
    # neighbouring regions never wait
    w.add(Descriptor(region=2000 + size, **common), **slow)
    w.add(Descriptor(region=2000 + 2 * size, **common), expect=NO_WAIT, **slow)
    w.add(Descriptor(region=2000, **common), expect=NO_WAIT, load_delay=20, combine_delay=20)
    # a rejection and a length error never wait, and a retransmission after the error neither
    w.add(Descriptor(region=4000, **common), **slow)
    w.add(Descriptor(region=4000, **dict(common, iter_max=0)), expect=NO_WAIT, **fast)
    w.add(Descriptor(region=3000, **common), length_error=1, expect=NO_WAIT, **fast)
    w.add(Descriptor(region=3000, **common), expect=NO_WAIT, **fast)
    w.add(Descriptor(region=4000, **dict(common, e=0)))
    # a decode long enough to saturate the cycle count
    w.add(Descriptor(region=5000, **common), decode_delay=66000)
    w.end_phase("overlap")


def phase_status(w, rng):
    """Short descriptors to fill the queue while the rate recovery holds off."""
    for _ in range(18):
        w.add(random_good(rng, w.lanes, w.harq_words))
    w.end_phase("status")


def phase_collide(w, rng):
    """Results whose headers meet a register write in the same cycle."""
    for bad in (1, 0, 1, 0, 1, 0):
        d = random_good(rng, w.lanes, w.harq_words)
        if bad:
            d.iter_max = 0
        w.add(d, status=0)
    w.end_phase("collide")


def phase_traffic(w, rng, count, name):
    for _ in range(count):
        if rng.random() < 0.2:
            d = random_good(rng, w.lanes, w.harq_words)
            d.layers = 0
            w.add(d)
        else:
            w.add(random_good(rng, w.lanes, w.harq_words),
                  length_error=int(rng.random() < 0.15))
    w.end_phase(name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    w = Writer(rng, args.lanes, HARQ_WORDS)
    phase_derived(w, rng)
    phase_reject(w, rng)
    phase_overlap(w, rng)
    phase_traffic(w, rng, 40, "traffic")
    phase_status(w, rng)
    phase_collide(w, rng)
    phase_traffic(w, rng, 30, "reset")
    phase_traffic(w, rng, 20, "after_reset")
    with open(args.output, "w", encoding="ascii") as out:
        out.write("\n".join(w.lines) + "\n")


if __name__ == "__main__":
    main()
