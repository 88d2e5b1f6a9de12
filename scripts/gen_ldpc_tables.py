#!/usr/bin/env python3
"""Writes rtl/ldpc/sop_ldpc_tables_pkg.sv from the base graphs, lifting sizes and CRC
polynomials of py3gpp 0.6.0, with the edge order of every layer chosen on the cycle model
of scripts/ldpc_schedule.py."""

import argparse
import math
import random
from importlib.resources import files

import numpy as np
from py3gpp import codes
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZarray

import ldpc_schedule

ROWS = {1: 46, 2: 42}
COLUMNS = {1: 68, 2: 52}
SETS = 8
CRCS = {"CRC16": "16", "CRC24A": "24A", "CRC24B": "24B"}

# layer counts the order is chosen for, the first one ahead of the others
TARGETS = {1: (46, 5), 2: (42,)}
WEIGHTS = (1.0, 0.3)
STEPS = {1: 40000, 2: 40000}
TEMPERATURE = 1.5
SEED = 1


def base_graph(bg):
    """Rows of (column, shift per set) in ascending column order, as bg1.csv and bg2.csv give them."""
    table = np.genfromtxt(files(codes).joinpath(f"bg{bg}.csv"), delimiter=";")
    rows = [[] for _ in range(ROWS[bg])]
    row = 0
    for line in table[2:]:
        if not np.isnan(line[0]):
            row = int(line[0])
        rows[row].append((int(line[1]), [int(v) for v in line[2:2 + SETS]]))
    for edges in rows:
        assert [c for c, _ in edges] == sorted(c for c, _ in edges)
        assert all(c < COLUMNS[bg] for c, _ in edges)
    return rows


def lifting_sizes():
    return sorted((z, k) for k, sizes in enumerate(getZarray()) for z in sizes)


def check_shift_range(rows):
    # the modulo unit relies on every shift value of a set being below that set's largest Z
    largest = [max(sizes) for sizes in getZarray()]
    for edges in rows:
        for _, shifts in edges:
            assert all(0 <= shifts[k] < largest[k] for k in range(SETS))


def first_order(rows):
    """Columns shared with the next layer first, columns shared with the previous layer last."""
    ordered = []
    count = len(rows)
    for layer, edges in enumerate(rows):
        previous = {c for c, _ in rows[(layer - 1) % count]}
        following = {c for c, _ in rows[(layer + 1) % count]}

        def key(edge):
            column = edge[0]
            return (column in previous) - (column in following), column

        ordered.append(sorted(edges, key=key))
    return ordered


def period(columns, layers):
    """Cycles of the second iteration, which the model shows to be the steady state."""
    starts, _ = ldpc_schedule.run(columns, layers, 2 * layers + 1)
    return starts[2 * layers] - starts[layers]


def improve_order(rows, targets, steps):
    """Simulated annealing over moves of one edge within its layer, scored by the cycle model.

    The score weighs the cycles per iteration at each target layer count, and the kept order
    is the best one with the first target ahead of the others.
    """
    rng = random.Random(SEED)
    columns = [[c for c, _ in edges] for edges in rows]
    movable = [layer for layer, edges in enumerate(columns) if len(edges) > 1]

    def score(order):
        cycles = tuple(period(order, layers) for layers in targets)
        return cycles, sum(w * c for w, c in zip(WEIGHTS, cycles))

    cycles, value = score(columns)
    best_cycles, best = cycles, [list(edges) for edges in columns]
    for step in range(steps):
        temperature = TEMPERATURE * (1 - step / steps) + 1e-3
        layer = rng.choice(movable)
        old = columns[layer]
        new = list(old)
        column = new.pop(rng.randrange(len(new)))
        new.insert(rng.randrange(len(new)), column)
        columns[layer] = new
        trial_cycles, trial_value = score(columns)
        if trial_value <= value or rng.random() < math.exp((value - trial_value) / temperature):
            cycles, value = trial_cycles, trial_value
            if cycles < best_cycles:
                best_cycles, best = cycles, [list(edges) for edges in columns]
        else:
            columns[layer] = old

    by_column = [dict(edges) for edges in rows]
    return [[(c, by_column[layer][c]) for c in best[layer]] for layer in range(len(rows))]


def crc_polynomial(name):
    """Generator polynomial without its leading term, from the CRC of a single one bit."""
    parity = nrCRCEncode(np.array([1]), name)[1:, 0]
    width = len(parity)
    poly = sum(int(b) << (width - 1 - i) for i, b in enumerate(parity))

    # the polynomial must reproduce nrCRCEncode on a longer block
    rng = np.random.default_rng(SEED)
    block = rng.integers(0, 2, 200)
    state = 0
    for bit in block:
        feedback = ((state >> (width - 1)) & 1) ^ int(bit)
        state = ((state << 1) & ((1 << width) - 1)) ^ (poly if feedback else 0)
    expected = nrCRCEncode(block, name)[len(block):, 0]
    assert [(state >> (width - 1 - i)) & 1 for i in range(width)] == [int(b) for b in expected]
    return width, poly


def sv_list(width, values, per_line=12):
    digits = (width + 3) // 4
    lines = []
    for i in range(0, len(values), per_line):
        chunk = values[i:i + per_line]
        lines.append("      " + ", ".join(f"{width}'h{v:0{digits}x}" for v in chunk))
    return ",\n".join(lines)


def graph_block(bg, rows):
    starts = [0]
    for edges in rows:
        starts.append(starts[-1] + len(edges))
    columns = [c for edges in rows for c, _ in edges]
    shifts = [[s[k] for edges in rows for _, s in edges] for k in range(SETS)]
    name = f"BG{bg}"
    out = [
        f"  localparam int {name}_ROWS = {len(rows)};",
        f"  localparam int {name}_EDGES = {starts[-1]};",
        f"  localparam logic [8:0] {name}_ROW_START[{len(rows) + 1}] = '{{",
        sv_list(9, starts) + "\n  };",
        f"  localparam logic [6:0] {name}_COL[{starts[-1]}] = '{{",
        sv_list(7, columns) + "\n  };",
        f"  localparam logic [8:0] {name}_SHIFT[{SETS}][{starts[-1]}] = '{{",
    ]
    sets = []
    for k in range(SETS):
        sets.append("    '{\n" + sv_list(9, shifts[k]) + "\n    }")
    out.append(",\n".join(sets) + "\n  };")
    return "\n".join(out)


def crc_block():
    out = []
    for name, code in CRCS.items():
        width, poly = crc_polynomial(code)
        out.append(f"  localparam int {name}_W = {width};")
        out.append(f"  localparam logic [{width - 1}:0] {name}_POLY = {width}'h{poly:0{width // 4}x};")
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    args = parser.parse_args()

    graphs = {}
    for bg in (1, 2):
        rows = base_graph(bg)
        check_shift_range(rows)
        graphs[bg] = improve_order(first_order(rows), TARGETS[bg], STEPS[bg])

    lifts = lifting_sizes()
    text = [
        "// generated by scripts/gen_ldpc_tables.py from py3gpp 0.6.0 (bg1.csv, bg2.csv, the",
        "// lifting sizes of 3GPP TS 38.212 Table 5.3.2-1 and the CRC polynomials of nrCRCEncode),",
        "// do not edit. The edges of every row are in processing order, and a polynomial omits",
        "// its leading term.",
        "package sop_ldpc_tables_pkg;",
        "",
        f"  localparam int LIFT_COUNT = {len(lifts)};",
        "  localparam logic [8:0] LIFT_Z[LIFT_COUNT] = '{",
        sv_list(9, [z for z, _ in lifts]) + "\n  };",
        "  localparam logic [2:0] LIFT_SET[LIFT_COUNT] = '{",
        sv_list(3, [k for _, k in lifts]) + "\n  };",
        "",
        crc_block(),
        "",
        graph_block(1, graphs[1]),
        "",
        graph_block(2, graphs[2]),
        "",
        "endpackage",
        "",
    ]
    with open(args.output, "w") as handle:
        handle.write("\n".join(text))

    columns = {bg: [[c for c, _ in edges] for edges in rows] for bg, rows in graphs.items()}
    print("\n".join(ldpc_schedule.report(columns, [(1, 46), (1, 5), (2, 42)])))


if __name__ == "__main__":
    main()
