#!/usr/bin/env python3
"""Prints the standard-cell count per unit and the worst setup slack; fails on a missing or unparsed report."""

import re
import sys
from pathlib import Path

MACROS = ("fakeregfile_", "fakeram")


def main():
    build = Path(sys.argv[1])
    stat = build / "reports/asap7/soursop/base/synth_stat.txt"
    sta = build / "sta.log"
    text = stat.read_text()
    if "=== design hierarchy ===" not in text:
        sys.exit(f"{stat}: no design hierarchy section")
    hierarchy = text.split("=== design hierarchy ===", 1)[1]

    units = []
    for line in hierarchy.splitlines():
        match = re.match(r"^\s+(\d+)\s+([\d.E+]+)\s+(\S+)$", line)
        if match:
            units.append((int(match.group(1)), match.group(3)))
        elif units and line.strip() == "":
            if len(units) > 1:
                break
    if not units or units[0][1] != "sop_top":
        sys.exit(f"{stat}: cannot parse the hierarchy table")

    # the totals block after the hierarchy table lists every cell type of the whole design
    totals = hierarchy.split(" cells\n", 1)[-1]
    macros = 0
    for line in totals.splitlines():
        match = re.match(r"^\s+(\d+)\s+[\d.E+]+\s+(\S+)$", line)
        if match and match.group(2).startswith(MACROS):
            macros += int(match.group(1))
    if macros == 0:
        sys.exit(f"{stat}: no macro cells found")

    total = units[0][0] - macros
    per_module = {}
    for count, name in units[1:]:
        module = name.split("$")[0]
        if module.startswith("sop_ram_"):
            continue
        cells, instances = per_module.get(module, (0, 0))
        per_module[module] = (cells + count, instances + 1)
    for module, (cells, instances) in per_module.items():
        print(f"cells {module:20s} {cells:6d} in {instances} instance(s)")
    print(f"macros: {macros}")
    print(f"standard cells outside macros: {total} (target under 55000)")

    slack = re.search(r"^worst setup slack: (-?[\d.]+) ps", sta.read_text(), re.M)
    if not slack:
        sys.exit(f"{sta}: no worst setup slack line")
    print(f"worst setup slack at the slow corner: {slack.group(1)} ps")


if __name__ == "__main__":
    main()
