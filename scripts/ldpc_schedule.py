#!/usr/bin/env python3
"""Cycle model of the LDPC decode pipeline, run on the edge order of rtl/ldpc/sop_ldpc_tables_pkg.sv."""

import argparse
import re
import sys
from pathlib import Path

ISSUE_TO_APP = 3
WRITE_TO_APP = 2
SLOTS = 3
COLUMNS = 68
ITERATIONS = 8
SETTLE = 6


def run(rows, layers, count):
    """Issue cycle of the first edge of each of `count` layers in decode order, and the last W.

    Edges issue one a cycle in ROM order. A column read at I is written at W, and a read of it
    waits until W + 1. An edge reaches the lanes at V = I + 3. Phase 2 of a layer starts the
    cycle after its last V and after the previous layer's phase 2, and writes one edge a cycle
    with W = P + 2. At most three layers are in flight, so the first issue of a layer waits
    until the cycle after the last W of the layer three places before it.
    """
    ready = [0] * COLUMNS
    issue = -1
    last_write = []
    phase2_end = -1
    starts = []
    for step in range(count):
        columns = rows[step % layers]
        earliest = issue + 1
        if len(last_write) >= SLOTS:
            earliest = max(earliest, last_write[-SLOTS] + 1)
        first = max(earliest, ready[columns[0]])
        issue = first
        for column in columns[1:]:
            issue = max(issue + 1, ready[column])
        starts.append(first)
        phase2 = max(issue + ISSUE_TO_APP + 1, phase2_end + 1)
        for position, column in enumerate(columns):
            ready[column] = phase2 + position + WRITE_TO_APP + 1
        phase2_end = phase2 + len(columns) - 1
        last_write.append(phase2_end + WRITE_TO_APP)
    return starts, last_write[-1]


def cycles_per_iteration(rows, layers):
    """Steady-state cycles from one iteration's first issue to the next."""
    starts, _ = run(rows, layers, SETTLE * layers + 1)
    return starts[SETTLE * layers] - starts[(SETTLE - 1) * layers]


def decode_cycles(rows, layers, iterations=ITERATIONS):
    """Cycles from the first issue to the last write of `iterations` iterations."""
    starts, end = run(rows, layers, iterations * layers)
    return end - starts[0] + 1


def read_tables(path):
    """Rows of columns in ROM order for each base graph of the generated package."""
    text = Path(path).read_text()
    graphs = {}
    for bg in (1, 2):
        values = {}
        for name in ("ROW_START", "COL"):
            match = re.search(rf"BG{bg}_{name}\[\d+\] = '\{{(.*?)\}};", text, re.S)
            if match is None:
                sys.exit(f"{path}: BG{bg}_{name} not found")
            values[name] = [int(v, 16) for v in re.findall(r"'h([0-9a-f]+)", match.group(1))]
        starts = values["ROW_START"]
        columns = values["COL"]
        graphs[bg] = [columns[starts[r]:starts[r + 1]] for r in range(len(starts) - 1)]
    return graphs


def report(graphs, cases):
    lines = []
    for bg, layers in cases:
        rows = graphs[bg]
        edges = sum(len(r) for r in rows[:layers])
        cycles = cycles_per_iteration(rows, layers)
        lines.append(
            f"BG{bg} {layers:2d} layers: {edges:3d} edges, {cycles:3d} cycles per iteration, "
            f"{cycles - edges:3d} stall cycles, {decode_cycles(rows, layers):4d} cycles for "
            f"{ITERATIONS} iterations")
    return lines


def main():
    root = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser()
    parser.add_argument("tables", nargs="?", default=root / "rtl/ldpc/sop_ldpc_tables_pkg.sv")
    parser.add_argument("--layers", type=int, nargs="*", help="layer counts, BG1 46 and 5 and BG2 42 by default")
    parser.add_argument("--bg", type=int, default=1)
    args = parser.parse_args()

    graphs = read_tables(args.tables)
    if args.layers:
        cases = [(args.bg, n) for n in args.layers]
    else:
        cases = [(1, 46), (1, 5), (2, 42)]
    print("\n".join(report(graphs, cases)))


if __name__ == "__main__":
    main()
