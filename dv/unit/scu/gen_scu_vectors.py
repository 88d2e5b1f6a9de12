#!/usr/bin/env python3
"""Leaf-LLR vectors for the sop_scu testbench.

Every slot keeps its own copy of its decided bits, and each leaf LLR is
computed again from the channel LLRs with a recursive fixed-point SC walk.
"""

import argparse
import pathlib

import numpy as np

LIST_SIZE = 8
LLR_MAX = 127
FROZEN, PAYLOAD, CRC = 0, 1, 2


def f_op(a, b):
    return np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))


def g_op(a, b, beta):
    return np.clip(b + (1 - 2 * beta) * a, -LLR_MAX, LLR_MAX)


def encode(bits):
    x = np.array(bits, dtype=np.int64)
    step = 1
    while step < len(x):
        view = x.reshape(-1, 2, step)
        view[:, 0, :] ^= view[:, 1, :]
        step *= 2
    return x


def leaf_llr(llrs, bits, leaf):
    if len(llrs) == 1:
        return int(llrs[0])
    half = len(llrs) // 2
    low, high = llrs[:half], llrs[half:]
    if leaf < half:
        return leaf_llr(f_op(low, high), bits, leaf)
    beta = encode(bits[:half])
    return leaf_llr(g_op(low, high, beta), bits[half:], leaf - half)


def schedule_cycles(n_log, kinds, delays):
    """Cycles from dec_start to tree_done of the sop_scu schedule."""
    size = 1 << n_log
    cycles = size // 8 * (n_log + 11) + 15 * size // 16
    for leaf, kind in enumerate(kinds):
        last = leaf == size - 1
        if kind == PAYLOAD:
            cycles += delays[leaf] + (3 if last else 1)
        elif kind == CRC:
            cycles += 4 if last else 1
        elif last:
            cycles += 4
    return cycles


def make_case(rng, n_log, payload, crc, abort=False, slowest=False, gaps=False):
    size = 1 << n_log
    llrs = rng.integers(-LLR_MAX, LLR_MAX + 1, size)
    llrs[rng.random(size) < 0.1] = LLR_MAX
    llrs[rng.random(size) < 0.1] = -LLR_MAX
    llrs[rng.random(size) < 0.05] = 0

    kinds = np.zeros(size, dtype=int)
    # non-frozen leaves sit mostly in the upper part of the tree
    weights = np.linspace(0.2, 1.0, size) ** 2
    chosen = rng.choice(size, payload + crc, replace=False, p=weights / weights.sum())
    chosen.sort()
    crc_leaves = set(rng.choice(chosen, crc, replace=False).tolist()) if crc else set()
    indices = np.zeros(size, dtype=int)
    payload_index = 0
    crc_index = 0
    for leaf in chosen:
        if leaf in crc_leaves:
            kinds[leaf] = CRC
            indices[leaf] = crc_index
            crc_index += 1
        else:
            kinds[leaf] = PAYLOAD
            indices[leaf] = payload_index
            payload_index += 1

    paths = [[] for _ in range(LIST_SIZE)]
    live = 1
    rows = []
    delays = {}
    abort_leaf = -1
    for leaf in range(size):
        expected = [leaf_llr(llrs, np.array(paths[slot], dtype=np.int64), leaf)
                    for slot in range(LIST_SIZE)]
        parents = [0] * LIST_SIZE
        bits = [0] * LIST_SIZE
        delay = 0
        kind = kinds[leaf]
        if kind == FROZEN:
            for slot in range(LIST_SIZE):
                paths[slot].append(0)
        elif kind == CRC:
            for slot in range(LIST_SIZE):
                paths[slot].append(int(expected[slot] < 0))
            live_slots = [s for s in range(LIST_SIZE) if live >> s & 1]
            if abort and abort_leaf < 0 and payload_index and rng.random() < 0.5:
                live = 0
                abort_leaf = leaf
            elif len(live_slots) > 1 and rng.random() < 0.3:
                kill = rng.choice(live_slots, rng.integers(1, len(live_slots)), replace=False)
                for slot in kill:
                    live &= ~(1 << int(slot))
        else:
            live_slots = [s for s in range(LIST_SIZE) if live >> s & 1]
            count = min(LIST_SIZE, 2 * len(live_slots))
            new_live = rng.choice(LIST_SIZE, count, replace=False)
            live = 0
            for slot in range(LIST_SIZE):
                parents[slot] = int(rng.choice(live_slots))
                bits[slot] = int(rng.integers(0, 2))
            for slot in new_live:
                live |= 1 << int(slot)
            paths = [paths[parents[slot]] + [bits[slot]] for slot in range(LIST_SIZE)]
            delay = 3 if slowest else int(rng.integers(1, 4))
            delays[leaf] = delay
        rows.append([kind, indices[leaf], delay, live] + parents + bits + expected)
        if abort_leaf >= 0:
            break

    # gaps in the leaf-type stream stretch the schedule, so its length is not checked
    if abort_leaf >= 0 or gaps:
        cycles = -1
    else:
        cycles = schedule_cycles(n_log, kinds, delays)
    lines = [f"{n_log} {abort_leaf} {cycles} {len(rows)} {int(gaps)}"]
    lines.append(" ".join(str(int(v)) for v in llrs))
    lines += [" ".join(str(int(v)) for v in row) for row in rows]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    args.out_dir.mkdir(parents=True, exist_ok=True)

    cases = [
        (5, 6, 4, False),
        (5, 10, 6, False),
        (6, 12, 8, False),
        (7, 30, 10, False),
        (7, 20, 12, True),
        (8, 60, 24, False),
        (9, 140, 24, False),
        (9, 40, 24, False),
        (9, 140, 24, False, True),
        (6, 20, 8, False, False, True),
    ]
    names = []
    for number, (n_log, payload, crc, *options) in enumerate(cases):
        name = f"case{number}_n{1 << n_log}.txt"
        (args.out_dir / name).write_text(make_case(rng, n_log, payload, crc, *options))
        names.append(name)
    (args.out_dir / "cases.txt").write_text("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
