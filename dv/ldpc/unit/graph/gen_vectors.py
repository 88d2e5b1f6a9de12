#!/usr/bin/env python3
"""Write base-graph vectors for the sop_ldpc_graph unit testbench, read straight from the
bg1.csv and bg2.csv files of py3gpp 0.6.0."""

import argparse
import csv
import random
from importlib.resources import files

from py3gpp import codes
from py3gpp.nrDLSCHInfo import getZarray

LAYERS = {1: 46, 2: 42}


def read_graph(bg):
    """{row: {column: [V for set 0..7]}} from the csv file."""
    rows = {}
    with open(files(codes).joinpath(f"bg{bg}.csv"), newline="") as handle:
        lines = list(csv.reader(handle, delimiter=";"))
    row = None
    for line in lines[2:]:
        if line[0].strip():
            row = int(line[0])
        rows.setdefault(row, {})[int(line[1])] = [int(v) for v in line[2:10]]
    assert sorted(rows) == list(range(LAYERS[bg]))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    sets = getZarray()
    lines = []
    cases = 0
    for bg in (1, 2):
        graph = read_graph(bg)
        for set_index, sizes in enumerate(sets):
            picks = sorted({sizes[0], sizes[-1], rng.choice(sizes)})
            for z in picks:
                layers = rng.choice([LAYERS[bg], LAYERS[bg], 4, 5, rng.randint(4, LAYERS[bg])])
                edges = sum(len(graph[row]) for row in range(layers))
                # whole iterations, then a stop somewhere in the next one
                iterations = rng.randint(1, 2)
                stop_after = iterations * edges + rng.randint(0, edges - 1)
                lines.append(f"{bg - 1} {z} {set_index} {layers} {stop_after}")
                cases += 1
                for row in range(layers):
                    entries = sorted(graph[row].items())
                    pairs = " ".join(f"{col} {values[set_index] % z}" for col, values in entries)
                    lines.append(f"{len(entries)} {pairs}")
    with open(args.output, "w") as handle:
        handle.write(f"{cases}\n")
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
