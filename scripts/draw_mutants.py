#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing into dv/mutants/mutants.tsv.

Lines are drawn once with shuf on a fixed seed. A later draw (--add) keeps
every existing row and appends new ones on lines not drawn before.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent

UNITS = {
    "host": ["sop_host.sv", "sop_host_regs.sv", "sop_host_seq.sv", "sop_host_result.sv", "sop_fifo.sv"],
    "ratercv": ["sop_ratercv.sv"],
    "pattern": ["sop_pattern.sv", "sop_pattern_setup.sv", "sop_pattern_stream.sv", "sop_pattern_eligible.sv"],
    "scu": [
        "sop_scu.sv",
        "sop_scu_pe.sv",
        "sop_scu_pe_adder.sv",
        "sop_scu_pe_output.sv",
        "sop_scu_llrmem.sv",
        "sop_scu_psum.sv",
    ],
    "pathmem": ["sop_pathmem.sv"],
    "select": ["sop_select.sv", "sop_select_net.sv"],
    "crc": ["sop_crc.sv"],
}

# unit tests where a unit has one, otherwise a top-level test (names from dv/tests.list)
UNIT_TEST = {
    "ratercv": "unit_ratercv",
    "pattern": "unit_pattern",
    "scu": "unit_scu",
    "select": "unit_select",
}
FILE_TEST = {
    "sop_host_regs.sv": "top_regs",
    "sop_host_seq.sv": "top_errors",
    "sop_host_result.sv": "top_result_stall",
    "sop_fifo.sv": "top_backpressure",
}
DEFAULT_TOP_TEST = "top_noisy"

HEADER = (
    "# deliberate test bugs: each row is a one-line fault applied only to a copy of rtl/ "
    "by scripts/run_mutants.sh, never to the product"
)
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<\-|])<(?![<=])", "<="),
    ("le_to_lt", r"(?<![<])<=", "<"),
    ("gt_to_ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<![>])>=", ">"),
    ("inc_to_dec", r"\+ 1\b", "- 1"),
    ("dec_to_inc", r"(?<![-\w)\]])(?<=\s)- 1\b", "+ 1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("band_to_bor", r"(?<![&'])&(?![&=])", "|"),
    ("bor_to_band", r"(?<![|'])\|(?![|=\-])", "&"),
    ("xor_to_and", r"(?<![~'])\^(?![~=])", "&"),
    ("index_flip", r"(?<=\[)(\d+)(?=\])", None),
]

DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|"
    r"typedef|import|module|endmodule|function|endfunction|task|endtask|\}|[A-Z]\w*\s*=|"
    r"[a-z]\w*_(t|e)\s+\w|\.[A-Z][A-Z0-9_]*\s*\(|`)"
)
CONTROL = re.compile(
    r"valid|ready|tvalid|tready|start|done|busy|state|count|ptr|pointer|addr|push|pop|full|empty|"
    r"running|stall|kill|finish|token|seen|accept|phase|step|beat|last|first|en|enable|"
    r"go|cycles?|pending|active|fill|issue|clear|mode|room|free|dispatch|wait|idle|end|"
    r"hold|stop|held|fire|cmd|loading|abort|advance|fetch|take|hit|op"
)
# counters and pointers kept in registers
POINTER = re.compile(r"\w*(row|level|word|index|idx|chunk|piece|tail|leaf)_(r|nxt)")


def code_lines(path):
    """Yield (number, text) for lines of logic, outside assertions, declarations and comments."""
    in_assert = False
    in_ports = False
    in_type = 0
    in_block_comment = False
    reset_depth = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw
        if in_block_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_block_comment = False
        text = re.sub(r"/\*.*?\*/", "", text)
        if "/*" in text:
            text = text.split("/*", 1)[0]
            in_block_comment = True
        code = text.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assert = True
            continue
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if re.match(r"^\s*module\b", code):
            in_ports = True
        if in_ports:
            if stripped.startswith(");"):
                in_ports = False
            continue
        if re.match(r"^\s*typedef\b", code) and "{" in code:
            in_type += 1
            continue
        if in_type:
            if stripped.startswith("}"):
                in_type -= 1
            continue
        if not stripped or DECLARATION.match(code):
            continue
        # reset values are constants checked by the reset tests, not one-line logic
        if reset_depth:
            for token in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if token == "begin" else -1
                if reset_depth == 0:
                    break
            continue
        if re.match(r"^\s*if \(!i_rst_n\) begin", code):
            reset_depth = 1
            continue
        # loop headers and clock edges are structure, not logic
        if re.match(r"^\s*(for|always\w*)\b", code):
            continue
        yield number, raw


def assignment_end(code):
    """Position just past the assignment operator, or 0 for a line without one."""
    if re.match(r"^\s*(end\s+else\s+)?if\b", code):
        return 0
    match = re.search(r"(?<![=!<>])(<=|=)(?!=)", code)
    return match.end() if match else 0


def sites(code):
    """Operator sites on a line in position order: (position, name, match)."""
    found = []
    # the target of a non-blocking assignment is not a comparison
    assign = re.match(r"^\s*[\w\.\[\]:\s'+-]+?\s*<=", code)
    target = assign.end() - 2 if assign else -1
    names = [operator[0] for operator in OPERATORS]
    for name, pattern, _ in OPERATORS:
        for match in re.finditer(pattern, code):
            if name == "le_to_lt" and match.start() == target:
                continue
            # a flipped index on the target of an assignment gives a second driver
            if name == "index_flip" and match.start() < assignment_end(code):
                continue
            # a cast width is not arithmetic
            if name in ("inc_to_dec", "dec_to_inc") and code[match.end() :].startswith(")'"):
                continue
            found.append((match.start(), name, match))
    found.sort(key=lambda item: (item[0], names.index(item[1])))
    return found


def apply(code, site):
    _, name, match = site
    replacement = dict((o[0], o[2]) for o in OPERATORS)[name]
    if name == "index_flip":
        replacement = str(int(match.group(1)) ^ 1)
    return code[: match.start()] + replacement + code[match.end() :]


def classify(code):
    for word in re.findall(r"[A-Za-z_]\w*", code):
        if POINTER.fullmatch(word):
            return "control"
        if any(CONTROL.fullmatch(part) for part in word.lower().split("_")):
            return "control"
    return "datapath"


def candidates():
    rows = []
    for unit, files in UNITS.items():
        for name in files:
            path = ROOT / "rtl" / name
            for number, raw in code_lines(path):
                code = raw.split("//", 1)[0]
                if sites(code):
                    rows.append((unit, name, number, classify(code), raw))
    return rows


def shuffled(keys, seed):
    text = "".join(key + "\n" for key in keys)
    result = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes "$0")', seed],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w") as out:
        out.write(HEADER + "\n")
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(row.get(c, "") for c in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--seed", default="soursop-scl mutants")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--add", action="store_true", help="append to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()

    pool = candidates()
    if args.list:
        for unit, name, number, kind, raw in pool:
            print(f"{unit}\t{name}:{number}\t{kind}\t{raw.strip()}")
        return 0

    table = pathlib.Path(args.table)
    existing = read_table(table)
    if existing and not args.add:
        sys.exit(f"{table} already holds a draw; use --add for a later draw")
    drawn = {(row["file"], row["line"]) for row in existing}

    by_key = {f"{name}:{number}": (unit, name, number, kind, raw) for unit, name, number, kind, raw in pool}
    fresh = [key for key, (_, name, number, _, _) in by_key.items() if (f"rtl/{name}", str(number)) not in drawn]
    order = shuffled(sorted(fresh), args.seed)

    # round robin over the units for each class, in shuffled order within a unit
    picked = []
    for kind, wanted in (("control", args.control), ("datapath", args.datapath)):
        queues = {unit: [k for k in order if by_key[k][0] == unit and by_key[k][3] == kind] for unit in UNITS}
        taken = 0
        while taken < wanted and any(queues.values()):
            for unit in UNITS:
                if taken < wanted and queues[unit]:
                    picked.append(queues[unit].pop(0))
                    taken += 1
        if taken < wanted:
            sys.exit(f"only {taken} {kind} lines available")

    rows = list(existing)
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    for key in picked:
        unit, name, number, kind, raw = by_key[key]
        code = raw.split("//", 1)[0].rstrip()
        options = sites(code)
        # a fixed choice among the line's operator sites
        digest = int(hashlib.sha256(f"{args.seed}:{key}".encode()).hexdigest(), 16)
        site = options[digest % len(options)]
        rows.append(
            {
                "id": f"m{next_id:02d}",
                "unit": unit,
                "file": f"rtl/{name}",
                "line": str(number),
                "class": kind,
                "old": code.strip(),
                "new": apply(code, site).strip(),
                "test": UNIT_TEST.get(unit, FILE_TEST.get(name, DEFAULT_TOP_TEST)),
                "waiver": "",
            }
        )
        next_id += 1
    write_table(table, rows)
    print(f"{len(picked)} rows added to {table}, {len(rows)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
