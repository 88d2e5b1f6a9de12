#!/usr/bin/env python3
"""Write code blocks for the sop_ldpc_output unit testbench: hard-decision columns, settings and
the expected result packet, with the CRC of py3gpp 0.6.0's nrCRCEncode."""

import argparse
import random

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZarray

CRC_NAMES = {0: None, 1: "16", 2: "24A", 3: "24B"}
CRC_LENGTHS = {0: 0, 1: 16, 2: 24, 3: 24}
KB = {1: 22, 2: 10}
WORD = 64
ITER_MAX = 63

# timed blocks come with columns back to back and an idle result port
DIRECTED = [
    # z, kp, crc, bg, flip, timed
    (384, 8448, 2, 1, False, True),
    (384, 8448, 3, 1, True, True),
    (64, 1408, 1, 1, False, True),
    (2, 44, 0, 1, False, False),
    (3, 30, 0, 2, False, False),
    (5, 110, 2, 1, False, False),
    (104, 1040, 1, 2, False, True),
    (104, 1040, 1, 2, True, False),
    (352, 7744, 2, 1, False, False),
    (320, 1088, 3, 1, False, False),
]

# the testbench resets the unit while the first of these drains, then sends the second
RESET_BLOCKS = [
    (384, 8448, 2, 1, False, False),
    (104, 1040, 1, 2, False, False),
]


def code_block(rng, z, kp, crc, flip):
    """KP bits, with the CRC of nrCRCEncode appended, and whether the CRC holds."""
    length = kp - CRC_LENGTHS[crc]
    payload = np.array([rng.randint(0, 1) for _ in range(length)], dtype=int)
    if crc:
        bits = [int(b) for b in nrCRCEncode(payload, CRC_NAMES[crc])[:, 0]]
    else:
        bits = [int(b) for b in payload]
    assert len(bits) == kp
    if flip:
        bits[rng.randrange(kp)] ^= 1
    held = True
    if crc:
        check = [int(b) for b in nrCRCEncode(np.array(bits[:length], dtype=int), CRC_NAMES[crc])[:, 0]]
        held = check[length:] == bits[length:]
    return bits, length, held


def hex_of(bits):
    value = sum(b << i for i, b in enumerate(bits))
    return f"{value:x}"


def write_block(rng, lines, lanes, z, kp, crc, bg, flip, timed):
    bits, length, held = code_block(rng, z, kp, crc, flip)
    iterations = rng.randint(1, ITER_MAX)
    stop_met = rng.random() < 0.8
    status = 0 if stop_met and held else 1
    columns = -(-kp // z)
    if not timed and rng.random() < 0.25:
        columns = KB[bg]

    # filler bits above KP are random, lanes at or above Z are zero
    cb = bits + [rng.randint(0, 1) for _ in range(columns * z - kp)]
    lines.append(f"{z} {kp} {crc} {length} {iterations} {int(stop_met)} {columns} {status} {int(timed)}")
    for c in range(columns):
        lines.append(hex_of(cb[c * z:(c + 1) * z] + [0] * (lanes - z)))
    words = -(-length // WORD)
    payload = bits[:length] + [0] * (words * WORD - length)
    lines.append(" ".join([str(words)] + [hex_of(payload[w * WORD:(w + 1) * WORD]) for w in range(words)]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--blocks", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    sizes = sorted(z for group in getZarray() for z in group if z <= args.lanes)
    lines = []
    count = 0
    for z, kp, crc, bg, flip, timed in DIRECTED:
        if z <= args.lanes:
            write_block(rng, lines, args.lanes, z, kp, crc, bg, flip, timed)
            count += 1
    for _ in range(args.blocks):
        z = rng.choice(sizes)
        bg = rng.choice((1, 2))
        crc = rng.choice([c for c, bits in CRC_LENGTHS.items() if bits < KB[bg] * z])
        kp = rng.randint(CRC_LENGTHS[crc] + 1, KB[bg] * z)
        write_block(rng, lines, args.lanes, z, kp, crc, bg, rng.random() < 0.3, False)
        count += 1
    for z, kp, crc, bg, flip, timed in RESET_BLOCKS:
        z = min(z, max(sizes))
        write_block(rng, lines, args.lanes, z, min(kp, KB[bg] * z), crc, bg, flip, timed)
        count += 1
    with open(args.output, "w") as handle:
        handle.write(f"{count}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
