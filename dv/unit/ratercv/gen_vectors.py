#!/usr/bin/env python3
"""Write rate-recovery vectors for the sop_ratercv unit testbench."""

import argparse
import random

import numpy as np
from py3gpp.nrRateMatchPolar import subblock_interleaving

LLR_MAX = 127
PORT_MIN = -32
PORT_MAX = 31
REPETITION = 0
PUNCTURING = 1
SHORTENING = 2


def saturate(value):
    return max(-LLR_MAX, min(LLR_MAX, value))


def recover(llrs, n, mode):
    """Channel LLRs in natural order, from 38.212 section 5.4.1 run backwards."""
    e = len(llrs)
    if mode == REPETITION:
        y = [0] * n
        for k, value in enumerate(llrs):
            y[k % n] = value if k < n else saturate(y[k % n] + value)
    elif mode == PUNCTURING:
        y = [0] * (n - e) + list(llrs)
    else:
        y = list(llrs) + [LLR_MAX] * (n - e)
    positions = subblock_interleaving(np.arange(n))
    channel = [0] * n
    for index, position in enumerate(positions):
        channel[int(position)] = y[index]
    return channel


def beats_of(e):
    return (e + 7) // 8


def fill_chunks(n, e, mode):
    if mode == PUNCTURING:
        return (n - e) // 8
    if mode == SHORTENING:
        return n // 8 - beats_of(e)
    return 0


def cycle_bound(n, e, mode):
    # one beat a cycle from N = 256, about 40 extra cycles below
    if n >= 256:
        return beats_of(e) + fill_chunks(n, e, mode) + 8
    return beats_of(e) + 44


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.buffer = 0

    def load(self, n_log, mode, e, llrs=None, beats=None, no_gaps=False, timed=False):
        n = 1 << n_log
        if llrs is None:
            llrs = [self.rng.randint(PORT_MIN, PORT_MAX) for _ in range(e)]
        sent = beats_of(e) if beats is None else beats
        error = int(sent != beats_of(e))
        bound = cycle_bound(n, e, mode) if timed else 0
        self.lines.append(
            f"0 {self.buffer} {n_log} {mode} {e} {sent} {error} {int(no_gaps)} {bound}")
        self.lines.append(" ".join(str(v) for v in llrs))
        if not error:
            self.lines.append(" ".join(str(v) for v in recover(llrs, n, mode)))
        self.buffer ^= 1

    def drop(self, beats):
        e = 8 * beats
        llrs = [self.rng.randint(PORT_MIN, PORT_MAX) for _ in range(e)]
        self.lines.append(f"1 {self.rng.randint(0, 1)} 9 0 {e} {beats} 0 0 0")
        self.lines.append(" ".join(str(v) for v in llrs))

    def text(self):
        return "\n".join(self.lines + ["-1"]) + "\n"


def mode_for(n, e, below):
    return REPETITION if e >= n else below


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Writer(rng)

    # every code length and mode, around N and with E not a multiple of 8
    for n_log in range(5, 10):
        n = 1 << n_log
        low = max(1, n // 2 + 1)
        below = [n - 1, n - 3, n - 8, n - 9, rng.randint(low, n - 1)]
        above = [n, n + 1, n + 3, n + 8, n + 13, rng.randint(n + 1, min(2048, 8 * n))]
        for e in above:
            # below N = 256 the code length is only chosen for E up to 9N/8
            realistic = n >= 256 or 8 * e <= 9 * n
            out.load(n_log, REPETITION, e, no_gaps=realistic and e % 2 == 1, timed=realistic and e % 2 == 1)
        for e in below:
            for mode in (PUNCTURING, SHORTENING):
                timed = e % 2 == 1
                out.load(n_log, mode, e, no_gaps=timed, timed=timed)

    # shortening and puncturing extremes at N = 512
    out.load(9, SHORTENING, 257, no_gaps=True, timed=True)
    out.load(9, PUNCTURING, 289, no_gaps=True, timed=True)
    out.load(9, SHORTENING, 300)
    out.load(8, PUNCTURING, 145)

    # five passes of +31 and three of -32 must leave 31
    for n_log in (5, 6, 8, 9):
        n = 1 << n_log
        e = min(2048, 8 * n)
        passes = e // n
        llrs = [rng.randint(PORT_MIN, PORT_MAX) for _ in range(e)]
        for position in ([100, 255] if n >= 256 else range(n)):
            for repeat in range(passes):
                llrs[repeat * n + position] = PORT_MAX if repeat < 5 else PORT_MIN
        out.load(n_log, REPETITION, e, llrs=llrs, no_gaps=n_log == 8)

    # saturation with a strong bias, partial last beat
    for n_log, e in ((5, 250), (6, 333), (7, 1001), (8, 2047), (9, 2048), (9, 1500)):
        sign = rng.choice((-1, 1))
        llrs = [sign * rng.randint(20, 31) if rng.random() < 0.9 else rng.randint(PORT_MIN, PORT_MAX)
                for _ in range(e)]
        out.load(n_log, REPETITION, e, llrs=llrs)

    # length errors, each followed by a good load
    for n_log, e, beats in ((9, 400, 49), (9, 400, 51), (9, 400, 1), (8, 250, 40), (5, 30, 3),
                            (6, 100, 14), (7, 120, 13), (8, 300, 37), (5, 40, 2), (9, 2048, 255)):
        n = 1 << n_log
        out.load(n_log, mode_for(n, e, SHORTENING if e < n else REPETITION), e, beats=beats)
        out.load(n_log, mode_for(n, e, PUNCTURING), e)

    # drops
    for beats in (1, 2, 7, 33, 64):
        out.drop(beats)
        out.load(6, PUNCTURING, rng.randint(33, 63))

    # random mix
    for _ in range(40):
        n_log = rng.randint(5, 9)
        n = 1 << n_log
        e = rng.randint(max(1, n // 2), min(2048, 4 * n))
        mode = mode_for(n, e, rng.choice((PUNCTURING, SHORTENING)))
        out.load(n_log, mode, e, no_gaps=rng.random() < 0.3)

    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(out.text())


if __name__ == "__main__":
    main()
