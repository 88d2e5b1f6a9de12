#!/usr/bin/env bash
# usage: scripts/run_coverage.sh [build folder]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-$root/build}")/coverage
jobs=${COVERAGE_JOBS:-4}
cd "$root" || exit 1
rm -rf "$build/dat" "$build/logs" "$build/annotated"
mkdir -p "$build/dat" "$build/logs"

# builds
# The sop_scu unit testbench is run as well, because it starves the leaf-type
# stream and ends a tree on a payload leaf, which the top level never does.
# Coverage counters in every block stop Verilator from splitting the sort-stage
# array of sop_select_net, so UNOPTFLAT is waived in the top-level build only.
if ! verilator --binary --timing --assert -Wall -Wno-UNOPTFLAT --coverage-line --coverage-user \
  --x-assign unique --x-initial unique --timescale 1ns/100fs --top-module sop_tb_top -j 2 \
  --Mdir "$build/obj_tb" -f rtl/sop_top.f -f dv/tb/tb.f dv/tb/sop_tb_cover.sv \
  >"$build/build_tb.log" 2>&1; then
  tail -n 40 "$build/build_tb.log"
  echo "coverage: top-level build failed"
  exit 1
fi
if ! { python3 dv/unit/scu/gen_scu_vectors.py "$build/scu_vectors" &&
  verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM --coverage-line -j 2 \
    --top-module tb_scu --Mdir "$build/obj_scu" -o tb_scu \
    rtl/sop_pkg.sv rtl/sop_ram_1r1w.sv rtl/sop_clock_gate.sv rtl/sop_scu_pe_adder.sv \
    rtl/sop_scu_pe_output.sv rtl/sop_scu_pe.sv \
    rtl/sop_scu_llrmem.sv rtl/sop_scu_psum.sv rtl/sop_scu.sv dv/unit/scu/tb_scu.sv; } \
  >"$build/build_scu.log" 2>&1; then
  tail -n 40 "$build/build_scu.log"
  echo "coverage: sop_scu unit build failed"
  exit 1
fi

# a test passes when it exits cleanly and writes coverage data
run_one() {
  local name=$1 test=$2 vectors=$3 seed=$4 dat=$build/dat/$1.dat
  if [[ $name == unit_scu ]]; then
    "$build/obj_scu/tb_scu" +VEC_DIR="$build/scu_vectors" +verilator+coverage+file+"$dat"
  else
    "$build/obj_tb/Vsop_tb_top" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" ${vectors:++VECTORS="$root/$vectors"} +verilator+coverage+file+"$dat"
  fi >"$build/logs/$name.log" 2>&1 && [[ -s $dat ]] && touch "$build/logs/$name.pass" || rm -f "$dat"
}

# the top-level entries of dv/tests.list with their own arguments
mapfile -t runs < <(echo "unit_scu" &&
  awk -F'|' '$1 ~ /^top_/ {split($2, f, " "); print $1, f[4], f[5], f[6]}' dv/tests.list)
for entry in "${runs[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  read -r name test vectors seed <<<"$entry"
  run_one "$name" "$test" "${vectors:-}" "${seed:-1}" &
done
wait

failed=()
for entry in "${runs[@]}"; do
  name=${entry%% *}
  if [[ -f $build/logs/$name.pass ]]; then
    status=pass
  elif grep -qx "$name" dv/known_failures.txt; then
    status="known issue, no data"
  else
    status=FAIL
    failed+=("$name")
  fi
  printf '%-28s %s\n' "$name" "$status"
done

# merge and report
compgen -G "$build/dat/*.dat" >/dev/null || {
  echo "coverage: no test wrote coverage data"
  exit 1
}
verilator_coverage --write "$build/merged.dat" "$build"/dat/*.dat || exit 1
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" >/dev/null || exit 1
PYTHONPATH="$root/scripts" python3 - "$build/merged.dat" dv/coverage/exclusions.txt 90 <<'PYTHON'
import re
import sys

from coverage_points import figure, lines_of, select_lines

dat_path, exclusion_path, target = sys.argv[1], sys.argv[2], float(sys.argv[3])
problems = []


# exclusions: file | selector | reason
line_rules, cover_rules = {}, set()
for number, line in enumerate(open(exclusion_path), 1):
    line = line.strip()
    if not line or line.startswith("#"):
        continue
    fields = [field.strip() for field in line.split("|")]
    if len(fields) != 3 or not all(fields):
        sys.exit(f"{exclusion_path}:{number}: expected 'file | selector | reason'")
    if fields[1].startswith("cover "):
        cover_rules.add(fields[1].split()[1])
        continue
    chosen = select_lines(fields[0], fields[1])
    if not chosen:
        sys.exit(f"{exclusion_path}:{number}: '{fields[1]}' selects nothing in {fields[0]}")
    line_rules.setdefault(fields[0], set()).update(chosen)


# counts summed over instances; a branch arm stands for the lines of its body
# and is excluded with its first line
lines, branches, points = {}, {}, {}
for number, record in enumerate(open(dat_path), 1):
    record = record.strip()
    match = re.fullmatch(r"C '(.*)' (\d+)", record)
    if not match:
        if record and not record.startswith("#"):
            problems.append(f"{dat_path}:{number}: unparsed line")
        continue
    point = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
    count, path = int(match.group(2)), point["f"]
    if point["t"] == "user" and path == "dv/tb/sop_tb_cover.sv":
        points[point["o"]] = points.get(point["o"], 0) + count
    if not re.fullmatch(r"rtl/[^/]+\.sv", path) or point["t"] not in ("line", "branch"):
        continue
    excluded = line_rules.get(path, set())
    for n in lines_of(point):
        if n not in excluded:
            lines[(path, n)] = lines.get((path, n), 0) + count
    if point["t"] == "branch" and lines_of(point)[0] not in excluded:
        key = (path, point["l"], point["n"], point["o"])
        branches[key] = branches.get(key, 0) + count


print(f"\n{'file':<30} {'lines':>15} {'branches':>15}")
for path in sorted({key[0] for key in lines} | {key[0] for key in branches}) + [None]:
    row = [f"{hit:>4}/{total:<4} {share:5.1f}%" for hit, total, share in
           (figure(lines, path), figure(branches, path))]
    print(f"{path or 'total':<30} {row[0]} {row[1]}")
line_total, branch_total = figure(lines)[2], figure(branches)[2]
if not lines or not branches:
    problems.append("coverage: no line or branch data for rtl/")
if line_total < target or branch_total < target:
    problems.append(f"coverage: lines {line_total:.1f}% and branches {branch_total:.1f}%, "
                    f"under {target:.0f}%")

print()
for name in sorted(points):
    print(f"{name:<34} {points[name]:>8}{'  excluded' if name in cover_rules else ''}")
problems += [f"excluded cover point {name} does not exist" for name in sorted(cover_rules - set(points))]
missed = sorted(name for name, count in points.items() if count == 0 and name not in cover_rules)
if not points:
    problems.append("coverage: no cover points found")
if missed:
    problems.append(f"coverage: cover points never hit: {' '.join(missed)}")
for problem in problems:
    print(problem)
sys.exit(1 if problems else 0)
PYTHON
report=$?

if ((${#failed[@]})); then
  echo "coverage: tests failed: ${failed[*]}"
  exit 1
fi
exit $report
