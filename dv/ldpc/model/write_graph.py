"""Degrees of the base-graph rows and the lifting sizes, from py3gpp, for the testbench."""

import sys
from importlib.resources import files
from py3gpp import codes
from py3gpp.nrDLSCHInfo import getZlist

lines = []
sizes = [int(z) for z in getZlist()]
lines.append(f"{len(sizes)} " + " ".join(map(str, sizes)))
for bg, rows in ((1, 46), (2, 42)):
    degree = [0] * rows
    row = -1
    text = files(codes).joinpath(f"bg{bg}.csv").read_text().splitlines()
    for line in text[2:]:
        fields = line.split(";")
        if fields[0].strip():
            row = int(fields[0])
        if fields[1].strip():
            degree[row] += 1
    lines.append(f"{rows} " + " ".join(map(str, degree)))
open(sys.argv[1], "w").write("\n".join(lines) + "\n")
