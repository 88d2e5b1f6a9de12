#!/usr/bin/env python3
"""Prints the standard-cell count per unit and the worst setup slack; fails on a missing or unparsed report."""

import re
import sys
from pathlib import Path

MACROS = ("fakeregfile_", "fakeram")

# standard cells per unit, as budgeted in the design manual
BUDGET = {
    "sop_host": 5500,
    "sop_ratercv": 4800,
    "sop_pattern": 6000,
    "sop_scu": 19500,
    "sop_pathmem": 3500,
    "sop_select": 9800,
    "sop_crc": 4200,
    "sop_top": 200,
}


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

    # each sop_ram_ entry holds exactly one macro
    per_unit = dict.fromkeys(BUDGET, 0)
    for count, name in units[1:]:
        module, _, path = name.partition("$")
        instance = path.split(".")[1]
        unit = "sop_" + instance.removeprefix("u_")
        if unit not in per_unit:
            sys.exit(f"{stat}: instance {path} belongs to no budgeted unit")
        per_unit[unit] += count - (1 if module.startswith("sop_ram_") else 0)
    per_unit["sop_top"] = total - sum(per_unit.values())
    for unit, cells in per_unit.items():
        over = "  over budget" if cells > BUDGET[unit] else ""
        print(f"cells {unit:12s} {cells:6d} budget {BUDGET[unit]:6d}{over}")
    print(f"macros: {macros}")
    print(f"standard cells outside macros: {total} (budget {sum(BUDGET.values())}, target under 55000)")

    slack = re.search(r"^worst setup slack: (-?[\d.]+) ps", sta.read_text(), re.M)
    if not slack:
        sys.exit(f"{sta}: no worst setup slack line")
    print(f"worst setup slack at the slow corner: {slack.group(1)} ps")


if __name__ == "__main__":
    main()
