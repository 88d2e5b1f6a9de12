#!/usr/bin/env bash
# usage: scripts/run_coverage.sh [build folder]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-$root/build}")/coverage
jobs=${COVERAGE_JOBS:-4}
target=90
cd "$root" || exit 1

rm -rf "$build/dat" "$build/logs" "$build/annotated"
mkdir -p "$build/dat" "$build/logs"
failed=()

# coverage builds
# The sop_scu unit testbench is run as well, because it starves the leaf-type
# stream and ends a tree on a payload leaf, which the top level never does.
# Coverage counters in every block stop Verilator from splitting the sort-stage
# array of sop_select_net, so UNOPTFLAT is waived in the top-level build only.
model="$build/obj_tb/Vsop_tb_top"
build_top() {
  verilator --binary --timing --assert -Wall -Wno-UNOPTFLAT \
    --coverage-line --coverage-user \
    --x-assign unique --x-initial unique --timescale 1ns/100fs \
    --top-module sop_tb_top -j 2 \
    --Mdir "$build/obj_tb" \
    -f rtl/sop_top.f -f dv/tb/tb.f dv/tb/sop_tb_cover.sv >"$build/build_tb.log" 2>&1
}

build_scu() {
  python3 dv/unit/scu/gen_scu_vectors.py "$build/scu_vectors" &&
    verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM \
      --coverage-line -j 2 \
      --top-module tb_scu --Mdir "$build/obj_scu" -o tb_scu \
      rtl/sop_pkg.sv rtl/sop_ram_1r1w.sv rtl/sop_clock_gate.sv rtl/sop_scu_pe_adder.sv \
      rtl/sop_scu_pe_output.sv rtl/sop_scu_pe.sv rtl/sop_scu_llrmem.sv rtl/sop_scu_psum.sv \
      rtl/sop_scu.sv dv/unit/scu/tb_scu.sv
}

build_top &
top_pid=$!
build_scu >"$build/build_scu.log" 2>&1
scu_built=$?
if ! wait $top_pid; then
  tail -n 40 "$build/build_tb.log"
  echo "coverage: top-level build failed"
  exit 1
fi
if ((scu_built != 0)); then
  tail -n 40 "$build/build_scu.log"
  echo "coverage: sop_scu unit build failed"
  exit 1
fi

# one run of a top-level test, with the arguments of its dv/tests.list entry
run_top() {
  local name=$1
  local test=$2
  local vectors=$3
  local seed=$4
  local args=(+TEST="$test" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
    +verilator+coverage+file+"$build/dat/$name.dat")
  if [ -n "$vectors" ]; then
    args+=(+VECTORS="$root/$vectors")
  fi
  if "$model" "${args[@]}" >"$build/logs/$name.log" 2>&1 && [ -s "$build/dat/$name.dat" ]; then
    echo pass >"$build/logs/$name.status"
  else
    rm -f "$build/dat/$name.dat"
    echo FAIL >"$build/logs/$name.status"
  fi
}

run_scu() {
  if "$build/obj_scu/tb_scu" +VEC_DIR="$build/scu_vectors" \
    +verilator+coverage+file+"$build/dat/unit_scu.dat" >"$build/logs/unit_scu.log" 2>&1 &&
    [ -s "$build/dat/unit_scu.dat" ]; then
    echo pass >"$build/logs/unit_scu.status"
  else
    rm -f "$build/dat/unit_scu.dat"
    echo FAIL >"$build/logs/unit_scu.status"
  fi
}

names=(unit_scu)
run_scu &
while IFS='|' read -r name command; do
  name=$(echo "$name" | xargs)
  [[ $name == top_* ]] || continue
  read -r _ _ _ test vectors seed <<<"$command"
  names+=("$name")
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  run_top "$name" "$test" "${vectors:-}" "${seed:-1}" &
done <dv/tests.list
wait

for name in "${names[@]}"; do
  status=$(cat "$build/logs/$name.status" 2>/dev/null || echo FAIL)
  if [[ $status == FAIL ]] && grep -qx "$name" dv/known_failures.txt 2>/dev/null; then
    status="known issue, no data"
  elif [[ $status == FAIL ]]; then
    failed+=("$name")
  fi
  printf '%-28s %s\n' "$name" "$status"
done

if ! compgen -G "$build/dat/*.dat" >/dev/null; then
  echo "coverage: no test wrote coverage data"
  exit 1
fi

# merge and annotate
verilator_coverage --write "$build/merged.dat" "$build"/dat/*.dat || exit 1
verilator_coverage --write-info "$build/coverage.info" "$build/merged.dat" || exit 1
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" >/dev/null || exit 1

# per-file figures and cover points
python3 - "$build/merged.dat" dv/coverage/exclusions.txt "$target" <<'PYTHON'
import re
import sys

dat_path, exclusion_path, target = sys.argv[1:4]
target = float(target)

# exclusions: file, selector, reason
line_rules = {}
cover_rules = set()


# from the line holding text to the end that closes its begin, not counting a
# closing line that opens the next arm (end else begin)
def select_block(text, fragment):
    chosen = set()
    depth = 0
    for n, line in enumerate(text, 1):
        if not chosen and fragment not in line:
            continue
        chosen.add(n)
        for token in re.finditer(r"\b(begin|end)\b", line):
            depth += 1 if token.group(1) == "begin" else -1
            if depth == 0:
                if line[token.end():].strip():
                    chosen.discard(n)
                return chosen
    return chosen


def select_lines(path, selector):
    with open(path) as handle:
        text = handle.read().split("\n")
    kind, _, name = selector.partition(" ")
    if kind == "*":
        return set(range(1, len(text) + 1))
    if kind == "line":
        return {n for n, line in enumerate(text, 1) if name in line}
    if kind == "block":
        return select_block(text, name)
    if kind == "function":
        start = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
        stop = re.compile(r"^\s*endfunction\b")
    elif kind in ("ifdef", "ifndef"):
        start = re.compile(r"^\s*`" + kind + r"\s+" + re.escape(name) + r"\b")
        stop = re.compile(r"^\s*`(else|endif)\b")
    else:
        return None
    chosen = set()
    inside = False
    for n, line in enumerate(text, 1):
        if inside:
            chosen.add(n)
            inside = not stop.search(line)
        elif start.search(line):
            chosen.add(n)
            inside = True
    return chosen


with open(exclusion_path) as handle:
    for number, line in enumerate(handle, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{exclusion_path}:{number}: expected 'file | selector | reason'")
        path, selector, _ = fields
        if selector.startswith("cover "):
            cover_rules.add(selector.split()[1])
            continue
        chosen = select_lines(path, selector)
        if not chosen:
            sys.exit(f"{exclusion_path}:{number}: '{selector}' selects nothing in {path}")
        line_rules.setdefault(path, set()).update(chosen)


def lines_of(point):
    if "S" not in point:
        return [int(point["l"])]
    numbers = []
    for part in point["S"].split(","):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


# counts summed over instances
lines = {}
branches = {}
points = {}
with open(dat_path) as handle:
    for record in handle:
        match = re.match(r"C '(.*)' (\d+)$", record.strip())
        if not match:
            continue
        point = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
        count = int(match.group(2))
        path = point["f"]
        if point["t"] == "user" and path == "dv/tb/sop_tb_cover.sv":
            points[point["o"]] = points.get(point["o"], 0) + count
        if not re.fullmatch(r"rtl/[^/]+\.sv", path):
            continue
        # a branch arm also stands for the lines of its body, and is excluded with
        # its first line
        excluded = line_rules.get(path, set())
        if point["t"] not in ("line", "branch"):
            continue
        for number in lines_of(point):
            if number not in excluded:
                lines[(path, number)] = lines.get((path, number), 0) + count
        if point["t"] == "branch" and lines_of(point)[0] not in excluded:
            key = (path, point["l"], point["n"], point["o"])
            branches[key] = branches.get(key, 0) + count


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(table, path):
    counts = [count for key, count in table.items() if key[0] == path]
    return sum(1 for count in counts if count > 0), len(counts)


print()
print(f"{'file':<30} {'lines':>15} {'branches':>15} {'both':>7}")
totals = [0, 0, 0, 0]
for path in sorted({key[0] for key in lines} | {key[0] for key in branches}):
    line_hit, line_count = tally(lines, path)
    branch_hit, branch_count = tally(branches, path)
    totals = [a + b for a, b in zip(totals, [line_hit, line_count, branch_hit, branch_count])]
    print(f"{path:<30} {line_hit:>4}/{line_count:<4} {percent(line_hit, line_count):5.1f}%"
          f" {branch_hit:>4}/{branch_count:<4} {percent(branch_hit, branch_count):5.1f}%"
          f" {percent(line_hit + branch_hit, line_count + branch_count):6.1f}%")
line_total = percent(totals[0], totals[1])
branch_total = percent(totals[2], totals[3])
print(f"{'total':<30} {totals[0]:>4}/{totals[1]:<4} {line_total:5.1f}%"
      f" {totals[2]:>4}/{totals[3]:<4} {branch_total:5.1f}%"
      f" {percent(totals[0] + totals[2], totals[1] + totals[3]):6.1f}%")

print()
for name in sorted(cover_rules):
    if name not in points:
        sys.exit(f"excluded cover point {name} does not exist")
missed = sorted(name for name, count in points.items() if count == 0 and name not in cover_rules)
for name in sorted(points):
    note = "  excluded" if name in cover_rules else ""
    print(f"{name:<34} {points[name]:>8}{note}")

ok = True
if not points:
    print("coverage: no cover points found")
    ok = False
if missed:
    print(f"coverage: cover points never hit: {' '.join(missed)}")
    ok = False
if line_total < target or branch_total < target:
    print(f"coverage: lines {line_total:.1f}% and branches {branch_total:.1f}%, under {target:.0f}%")
    ok = False
sys.exit(0 if ok else 1)
PYTHON
report=$?

if ((${#failed[@]})); then
  echo "coverage: tests failed: ${failed[*]}"
  exit 1
fi
exit $report
