"""Exclusion selectors and tallies shared by scripts/run_coverage.sh and scripts/run_ldpc_coverage.sh."""

import re


# from the line holding the text to the end that closes its begin, without a
# closing line that opens the next arm (end else begin)
def select_block(text, fragment):
    chosen, depth = set(), 0
    for n, line in enumerate(text, 1):
        if chosen or fragment in line:
            chosen.add(n)
            for token in re.finditer(r"\b(begin|end)\b", line):
                depth += 1 if token.group(1) == "begin" else -1
                if depth == 0:
                    if line[token.end():].strip():
                        chosen.discard(n)
                    return chosen
    return chosen


def select_lines(path, selector):
    text = open(path).read().split("\n")
    kind, _, name = selector.partition(" ")
    if kind == "*":
        return set(range(1, len(text) + 1))
    if kind == "line":
        return {n for n, line in enumerate(text, 1) if name in line}
    if kind == "block":
        return select_block(text, name)
    if kind == "function":
        start, stop = r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(", r"^\s*endfunction\b"
    elif kind in ("ifdef", "ifndef"):
        start, stop = r"^\s*`" + kind + r"\s+" + re.escape(name) + r"\b", r"^\s*`(else|endif)\b"
    else:
        return set()
    chosen, inside = set(), False
    for n, line in enumerate(text, 1):
        if inside or re.search(start, line):
            chosen.add(n)
            inside = not (inside and re.search(stop, line))
    return chosen


def lines_of(point):
    if "S" not in point:
        return [int(point["l"])]
    numbers = []
    for part in point["S"].split(","):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def figure(table, path=None):
    counts = [count for key, count in table.items() if path in (None, key[0])]
    hit = sum(1 for count in counts if count > 0)
    return hit, len(counts), 100.0 * hit / len(counts) if counts else 0.0
