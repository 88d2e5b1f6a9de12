#!/usr/bin/env python3
"""Write combine and load vectors for the sop_ldpc_ratercv and sop_ldpc_harq testbench."""

import argparse
import random
import sys

import numpy as np
from py3gpp.nrDLSCHInfo import nrDLSCHInfo
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

HARQ_LANES = 32
HARQ_MAX = 31
APP_MAX = 127
PORT_MIN = -32
PORT_MAX = 31
QM_MAX = 8
K0_FACTORS = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
MODULATION = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}

STEP_INIT = 1
STEP_CB = 2
STEP_LOAD = 3


def saturate(value):
    return max(-HARQ_MAX, min(HARQ_MAX, value))


def ceil_div(a, b):
    return -(-a // b)


class Code:
    """Derived values of one code block descriptor."""

    def __init__(self, bg, z, kp, qm, e, rv, ncb=None, layers=4):
        self.bg = bg
        self.z = z
        self.kp = kp
        self.qm = qm
        self.e = e
        self.rv = rv
        self.layers = layers
        self.kb = 22 if bg == 1 else 10
        self.n = (66 if bg == 1 else 50) * z
        self.k = self.kb * z
        self.ncb = self.n if ncb is None else ncb
        self.fs = max(kp - 2 * z, 0)
        self.fe = self.k - 2 * z
        self.words_per_col = ceil_div(z, HARQ_LANES)
        self.region_words = ceil_div(self.ncb, z) * self.words_per_col
        self.row_len = e // qm
        self.beats = ceil_div(e, 8)
        self.k0 = (K0_FACTORS[bg][rv] * self.ncb // self.n) * z
        assert e % qm == 0 and e > 0
        assert self.fe < self.ncb <= self.n
        assert 0 < kp <= self.k

    def positions(self):
        """Circular-buffer position of every e-index, 38.212 section 5.4.2.1."""
        positions = []
        p = self.k0
        while len(positions) < self.e:
            if not self.fs <= p < self.fe:
                positions.append(p)
            p = (p + 1) % self.ncb
        return positions

    def word_lane(self, p):
        word = (p // self.z) * self.words_per_col + (p % self.z) // HARQ_LANES
        return word, (p % self.z) % HARQ_LANES


def check_against_py3gpp(code):
    """Soft bit t of py3gpp's rate matcher output must come from our position of its e-index."""
    assert code.ncb == code.n
    d = np.arange(code.n, dtype=int) + 1
    d[code.fs:code.fe] = -1
    out = nrRateMatchLDPC(d.reshape(-1, 1), code.e, code.rv, MODULATION[code.qm], 1)
    positions = code.positions()
    for t in range(code.e):
        j = (t % code.qm) * code.row_len + t // code.qm
        if int(out[t]) != positions[j] + 1:
            return False
    return True


def check_recovery_against_py3gpp(rng, transport_bits, rate, qm, e, rv):
    """Unsaturated sums per position must equal py3gpp's nrRateRecoverLDPC for one code block."""
    info = nrDLSCHInfo(transport_bits, rate)
    assert info["C"] == 1
    code = Code(int(info["BGN"]), int(info["Zc"]), int(info["K"] - info["F"]), qm, e, rv)
    llrs = [rng.randint(PORT_MIN, PORT_MAX) for _ in range(e)]
    recovered = nrRateRecoverLDPC(np.array(llrs, dtype=float), transport_bits, rate, rv,
                                  MODULATION[qm], 1, numCB=1)[:, 0]
    sums = [0] * code.n
    for p, value in contributions(code, llrs):
        sums[p] += value
    for p in range(code.n):
        if code.fs <= p < code.fe:
            if not np.isinf(recovered[p]):
                return False
        elif recovered[p] != sums[p]:
            return False
    return True


def contributions(code, llrs):
    """(e-index order) soft bits in the order the combining adds them."""
    positions = code.positions()
    order = []
    for block in range(ceil_div(code.row_len, 32)):
        for row in range(code.qm):
            for symbol in range(32 * block, min(32 * block + 32, code.row_len)):
                j = row * code.row_len + symbol
                order.append((positions[j], llrs[symbol * code.qm + row]))
    return order


class Buffer:
    """HARQ buffer model, a word is a list of 32 values or None when undefined."""

    def __init__(self, words):
        self.words = [None] * words

    def combine(self, code, base, new, llrs):
        touched = set()
        for p, value in contributions(code, llrs):
            word, lane = code.word_lane(p)
            address = base + word
            if new and word not in touched:
                self.words[address] = [0] * HARQ_LANES
            touched.add(word)
            stored = self.words[address]
            stored[lane] = saturate(stored[lane] + value)
        if new:
            for word in range(code.region_words):
                if word not in touched:
                    self.words[base + word] = [0] * HARQ_LANES

    def undefine(self, base, count):
        for address in range(base, base + count):
            self.words[address] = None

    def load(self, code, base):
        groups = []
        cols = code.kb + code.layers
        for col in range(cols):
            for group in range(code.words_per_col):
                values = []
                for lane in range(HARQ_LANES):
                    x = col * code.z + HARQ_LANES * group + lane
                    if HARQ_LANES * group + lane >= code.z:
                        values.append(0)
                    elif code.kp <= x < code.k:
                        values.append(APP_MAX)
                    elif col < 2 or x - 2 * code.z >= code.ncb:
                        values.append(0)
                    else:
                        stored = self.words[base + (col - 2) * code.words_per_col + group]
                        assert stored is not None, "load of an undefined word"
                        values.append(stored[lane])
                groups.append(values)
        return groups


def job_fields(code):
    positions = code.positions()
    starts = [positions[row * code.row_len] if row < code.qm else 0 for row in range(QM_MAX)]
    return [
        code.qm, code.e, code.beats, code.row_len, code.z, code.words_per_col, code.ncb, code.fs,
        code.fe, code.fe // code.z, code.fe % code.z
    ] + starts + [p // code.z for p in starts] + [p % code.z for p in starts]


class Writer:

    def __init__(self, rng, words):
        self.rng = rng
        self.lines = []
        self.buffer = Buffer(words)
        self.cases = 0

    def init(self, base, count, low=PORT_MIN, high=PORT_MAX):
        self.lines.append(f"{STEP_INIT} {count}")
        for address in range(base, base + count):
            values = [self.rng.randint(low, high) for _ in range(HARQ_LANES)]
            self.buffer.words[address] = values
            self.lines.append(f"{address} " + " ".join(str(v) for v in values))

    def llrs(self, code, low=PORT_MIN, high=PORT_MAX):
        return [self.rng.randint(low, high) for _ in range(code.e)]

    def cb(self, code, base, new, llrs=None, sent_beats=None, gaps=0, ready=100, measure=0,
           reset_at=0, label=""):
        """One packet, sent_beats other than the beat count makes a length error."""
        if llrs is None:
            llrs = self.llrs(code)
        sent = code.beats if sent_beats is None else sent_beats
        error = int(sent != code.beats)
        aborted = error or reset_at > 0
        self.cases += 1
        self.lines.append(f"{STEP_CB} 0 {int(new)} {base} {code.region_words} {gaps} {ready} "
                          f"{measure} {reset_at} {error} {label or 'cb'}")
        self.lines.append(" ".join(str(v) for v in job_fields(code)))
        stream = llrs + [self.rng.randint(PORT_MIN, PORT_MAX) for _ in range(8 * sent - code.e)]
        self.lines.append(f"{sent} " + " ".join(str(v) for v in stream[:8 * sent]))
        if aborted:
            self.buffer.undefine(base, code.region_words)
            self.lines.append("0")
        else:
            self.buffer.combine(code, base, new, llrs)
            self.lines.append("1")
            for address in range(base, base + code.region_words):
                self.lines.append(" ".join(str(v) for v in self.buffer.words[address]))

    def drop(self, beats, gaps=0):
        self.cases += 1
        self.lines.append(f"{STEP_CB} 1 0 0 0 {gaps} 100 0 0 0 drop")
        self.lines.append(" ".join(["2", str(8 * beats), str(beats), str(4 * beats)] + ["0"] * 31))
        self.lines.append(f"{beats} " + " ".join(
            str(self.rng.randint(PORT_MIN, PORT_MAX)) for _ in range(8 * beats)))
        self.lines.append("0")

    def load(self, code, base, delay=0):
        """A delay above 0 starts the load that many cycles after the next packet's job is taken."""
        self.cases += 1
        groups = self.buffer.load(code, base)
        cols = code.kb + code.layers
        self.lines.append(f"{STEP_LOAD} {delay} {base} {code.z} {code.words_per_col} {cols} "
                          f"{code.kp} {code.k} {code.ncb}")
        for values in groups:
            self.lines.append(" ".join(str(v) for v in values))

    def text(self):
        return "\n".join(self.lines + ["-1"]) + "\n"


def mixed_sign_llrs(rng, code, magnitude=20):
    """Large values of both signs so that repeated positions saturate both ways."""
    values = []
    for _ in range(code.e):
        if rng.random() < 0.8:
            values.append(rng.choice((-1, 1)) * rng.randint(magnitude, 31))
        else:
            values.append(rng.randint(PORT_MIN, PORT_MAX))
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--harq-words", type=int, default=8192)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # positions and row order against py3gpp, full circular buffer
    checks = [
        Code(1, 384, 8448, 2, 25344, 0),
        Code(1, 384, 8000, 2, 16000, 0),
        Code(1, 384, 8000, 6, 40002, 2),
        Code(2, 16, 100, 4, 1204, 1),
        Code(2, 16, 120, 8, 2000, 3),
        Code(1, 7, 120, 6, 996, 2),
        Code(1, 2, 30, 2, 300, 3),
        Code(2, 2, 12, 4, 400, 1),
        Code(1, 36, 700, 8, 1704, 1),
        Code(2, 104, 1040, 4, 2080, 0),
        Code(2, 16, 20, 2, 1500, 0),
    ]
    for code in checks:
        if not check_against_py3gpp(code):
            print(f"error: positions differ from py3gpp for BG{code.bg} Z={code.z} "
                  f"KP={code.kp} QM={code.qm} E={code.e} RV={code.rv}")
            return 1

    for transport_bits, rate, qm, e, rv in ((4000, 0.5, 2, 9000, 0), (1000, 0.3, 4, 3000, 2),
                                            (300, 0.7, 6, 2502, 3), (8000, 0.4, 8, 30000, 1)):
        if not check_recovery_against_py3gpp(rng, transport_bits, rate, qm, e, rv):
            print(f"error: recovered sums differ from py3gpp for TBS {transport_bits} R {rate}")
            return 1

    out = Writer(rng, args.harq_words)
    big = 0
    small = 1000

    # old non-zero values everywhere the cases write
    out.init(big, 792)
    out.init(small, 2200)

    # new data with E/QM off a word boundary at every QM into a region holding old values
    for qm, e in ((2, 2 * 1193), (4, 4 * 601), (6, 6 * 413), (8, 8 * 1174)):
        code = Code(1, 384, 8448, qm, e, 0)
        out.cb(code, big, True, label=f"new_qm{qm}")
        out.load(code, big)

    # combine a retransmission, fillers at every RV
    for rv in range(4):
        code = Code(1, 384, 8000, 4, 4 * 1513, rv)
        out.cb(code, big, rv == 0, label=f"fill_rv{rv}")
    out.load(Code(1, 384, 8000, 4, 4 * 1513, 3, layers=6), big)

    # positions hit twice, saturating both ways, with and without fillers
    for bg, z, kp, qm, rv in ((2, 16, 100, 2, 0), (2, 16, 160, 6, 2), (1, 7, 120, 4, 1),
                              (1, 16, 300, 8, 3)):
        code = Code(bg, z, kp, qm, qm * (3 * (50 if bg == 2 else 66) * z // qm // 2 + 5), rv)
        assert code.e > code.ncb - (code.fe - code.fs)
        out.cb(code, small, True, llrs=mixed_sign_llrs(rng, code), label=f"twice_z{z}_qm{qm}")
        out.cb(code, small, False, llrs=mixed_sign_llrs(rng, code), label=f"twice_comb_z{z}")
        out.load(code, small)

    # limited buffer, NCB below N
    for bg, z, kp, qm, e, rv, ncb in ((1, 384, 8448, 8, 8 * 2000, 2, 20000),
                                      (1, 64, 1200, 2, 2 * 1700, 3, 3000),
                                      (2, 16, 150, 4, 4 * 300, 1, 600),
                                      (2, 2, 16, 2, 2 * 40, 2, 17)):
        code = Code(bg, z, kp, qm, e, rv, ncb=ncb, layers=5)
        label = f"lbrm_z{z}"
        if ncb == 17:
            out.cb(code, small, True, llrs=mixed_sign_llrs(rng, code), label=label)
        else:
            out.cb(code, small, True, label=label)
            out.cb(Code(bg, z, kp, qm, e, (rv + 2) % 4, ncb=ncb), small, False, label=label)
        out.load(code, small)

    # NCB a whole number of columns, with columns loaded past the region
    for bg, z, kp, qm, ncb, layers in ((2, 16, 150, 4, 320, 20), (1, 64, 1300, 6, 2560, 30)):
        code = Code(bg, z, kp, qm, qm * 400, rng.randint(0, 3), ncb=ncb, layers=layers)
        out.cb(code, small, True, label=f"ncb_columns_z{z}")
        out.load(code, small)

    # small and odd lifting sizes, each QM
    for bg, z, kp in ((1, 2, 30), (2, 2, 14), (1, 7, 140), (2, 7, 60), (1, 16, 352), (2, 16, 120)):
        for qm in (2, 4, 6, 8):
            n = (66 if bg == 1 else 50) * z
            e = qm * rng.randint(max(1, n // (2 * qm)), 2 * n // qm)
            rv = rng.randint(0, 3)
            code = Code(bg, z, kp, qm, e, rv, layers=rng.randint(4, 8))
            out.cb(code, small, rng.random() < 0.5, gaps=20, ready=70, label=f"z{z}_qm{qm}")
            out.load(code, small)

    # fillers reaching into the punctured columns, so a wrap lands on a filler
    for qm, rv in ((2, 0), (6, 3)):
        code = Code(2, 16, 20, qm, qm * 250, rv, layers=6)
        assert code.fs == 0
        out.cb(code, small, True, llrs=mixed_sign_llrs(rng, code), label=f"fill_from_zero_qm{qm}")
        out.load(code, small)

    # one symbol a row, and a packet of E_MAX soft bits
    for qm in (2, 4, 6, 8):
        code = Code(1, 64, 1200, qm, qm, rng.randint(0, 3))
        out.cb(code, small, qm != 4, gaps=30, ready=50, label=f"one_symbol_qm{qm}")
    code = Code(1, 384, 8448, 2, 131064, 1, layers=8)
    out.cb(code, big, True, llrs=mixed_sign_llrs(rng, code, 10), label="e_max")
    out.load(code, big)

    # Z not a multiple of 32, three words in one run
    for z, kp in ((36, 700), (72, 1500), (104, 2000), (240, 5000)):
        qm = rng.choice((2, 4, 6, 8))
        code = Code(1, z, kp, qm, qm * rng.randint(300, 900), rng.randint(0, 3))
        out.cb(code, small, True, gaps=10, ready=80, label=f"z{z}")
        out.cb(Code(1, z, kp, qm, qm * rng.randint(300, 900), rng.randint(0, 3)), small, False,
               label=f"z{z}")
        out.load(code, small)

    # length errors early and late, then the same region again
    code = Code(1, 64, 1300, 6, 6 * 700, 0)
    out.cb(code, small, True, sent_beats=3, label="len_early")
    out.cb(code, small, True, sent_beats=code.beats - 1, label="len_late_short")
    out.cb(code, small, True, sent_beats=code.beats + 5, label="len_long")
    out.cb(code, small, True, label="after_len")
    out.load(code, small)

    # dropped packets
    for beats in (1, 9, 40):
        out.drop(beats, gaps=30)

    # a load of one region while another combines, started at several points of the packet so
    # that the loader's first reads meet requests in flight
    load_code = Code(1, 384, 8448, 8, 8 * 1174, 0, layers=46)
    out.cb(load_code, big, True, label="before_overlap")
    for qm, rv, delay, z in ((2, 1, 1, 128), (8, 2, 60, 128), (4, 0, 97, 384), (6, 3, 150, 36),
                             (2, 2, 233, 384), (8, 1, 310, 104), (4, 3, 41, 16)):
        code = Code(1, z, 22 * z - 50, qm, qm * 1200, rv)
        out.load(load_code, big, delay=delay)
        out.cb(code, small, rv % 2 == 1, gaps=10 if delay % 2 else 0, ready=90 if delay % 2 else 100,
               label=f"overlap_qm{qm}_delay{delay}")
        out.load(code, small)

    # random ready and gaps
    for _ in range(6):
        bg = rng.choice((1, 2))
        z = rng.choice((4, 12, 32, 48, 96, 160, 208, 384))
        kb = 22 if bg == 1 else 10
        kp = rng.randint(kb * z // 2, kb * z)
        qm = rng.choice((2, 4, 6, 8))
        n = (66 if bg == 1 else 50) * z
        e = qm * rng.randint(1, min(3 * n, 12000) // qm)
        code = Code(bg, z, kp, qm, e, rng.randint(0, 3), layers=rng.randint(4, 12))
        out.cb(code, small, rng.random() < 0.5, gaps=rng.choice((0, 25, 50)),
               ready=rng.choice((30, 60, 100)), label="random")
        out.load(code, small)

    # a reset in mid-packet, then new data into the same region
    code = Code(1, 96, 2000, 4, 4 * 900, 1)
    out.cb(code, small, True, reset_at=300, label="reset")
    out.cb(code, small, True, label="after_reset")
    out.load(code, small)
    out.load(load_code, big)

    # stream rate with no gaps and a ready port, one beat a cycle from Z = 32
    for z in (2, 8, 16, 32, 36, 104, 384):
        for qm in (2, 6, 8):
            kp = 22 * z
            e = qm * (3000 // qm)
            code = Code(1, z, kp, qm, e, 0)
            out.cb(code, small, True, measure=1, label=f"rate_z{z}_qm{qm}")

    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(out.text())
    print(f"{out.cases} cases, {len(checks)} py3gpp rate-matching and 4 rate-recovery checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
