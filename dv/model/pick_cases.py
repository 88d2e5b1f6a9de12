#!/usr/bin/env python3
"""Copy the first candidate of every code length and mode from a vector set."""

import argparse
import re
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source")
    parser.add_argument("out")
    args = parser.parse_args()

    blocks = Path(args.source).read_text().split("\n\n")[1:]
    picked = {}
    for block in blocks:
        match = re.match(r"# (N=\d+ \w+) ", block)
        if match and match.group(1) not in picked:
            picked[match.group(1)] = block.strip()

    source = Path(args.source).name
    header = (
        f"# first candidate of every N and mode of {source}, {len(picked)} candidates\n"
        f"# written by: python3 dv/model/pick_cases.py {args.source} {args.out}\n\n"
    )
    Path(args.out).write_text(header + "\n\n".join(picked.values()) + "\n")


if __name__ == "__main__":
    main()
