#!/usr/bin/env bash
# usage: scripts/run_ldpc_coverage.sh [build folder]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-$root/build/ldpc}")/coverage
jobs=${COVERAGE_JOBS:-4}
list=dv/ldpc/tests.list
cd "$root" || exit 1
start=$SECONDS
rm -rf "$build/dat" "$build/logs" "$build/runs" "$build/annotated" "$build/status.txt"
mkdir -p "$build/dat" "$build/logs" "$build/runs" "$build/top/lanes64"

# builds
# The top level is built where dv/ldpc/run_top.sh looks for its model, so the
# tests keep the vectors, seeds and arguments of the test list. That script
# rebuilds a model older than its sources without coverage, so the model is
# touched once it is built.
build_top() {
  verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM --coverage-line --coverage-user \
    --x-assign unique --x-initial unique --timescale 1ns/100fs +define+SOP_LDPC_LANES=64 \
    --top-module sop_ldpc_tb_top -j 2 --Mdir "$build/top/lanes64" \
    -f rtl/ldpc/sop_ldpc_top.f -f dv/ldpc/tb/tb.f &&
    touch "$build/top/lanes64/Vsop_ldpc_tb_top"
}

# The output unit testbench reads out columns of more than 64 bits, which the
# 64-lane top level cannot hold, and code blocks with K' of at most Z. It takes
# the place of a 384-lane top-level run, whose build takes minutes longer. The
# host unit testbench runs a decode long enough to saturate the cycle count of
# its result. The top-level tests ldpc_kp_small and ldpc_cycles_saturate reach
# both as well.
build_output() {
  python3 dv/ldpc/unit/output/gen_vectors.py "$build/unit_output/vectors.txt" --seed 1 &&
    verilator --binary --timing --assert --timescale 1ns/1ps -Wall -Wno-UNUSEDPARAM --coverage-line \
      -j 2 --top-module tb_output --Mdir "$build/unit_output/obj" -o tb_output \
      rtl/ldpc/sop_ldpc_pkg.sv rtl/ldpc/sop_ldpc_tables_pkg.sv rtl/sop_ram_1rw.sv \
      rtl/ldpc/sop_ldpc_output_crc.sv rtl/ldpc/sop_ldpc_output.sv dv/ldpc/unit/output/tb_output.sv
}

build_host() {
  python3 dv/ldpc/unit/host/gen_vectors.py "$build/unit_host/vectors.txt" --lanes 64 --seed 1 &&
    verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-DECLFILENAME --coverage-line \
      -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" +define+SOP_LDPC_LANES=64 \
      --top-module tb_ldpc_host --Mdir "$build/unit_host/obj" -o tb_ldpc_host \
      rtl/ldpc/sop_ldpc_pkg.sv rtl/ldpc/sop_ldpc_tables_pkg.sv rtl/sop_ram_1r1w.sv \
      rtl/sop_clock_gate.sv rtl/sop_fifo.sv rtl/ldpc/sop_ldpc_host_setup.sv \
      rtl/ldpc/sop_ldpc_host_seq.sv rtl/ldpc/sop_ldpc_host_result.sv \
      rtl/ldpc/sop_ldpc_host_regs.sv rtl/ldpc/sop_ldpc_host.sv dv/ldpc/unit/host/tb_ldpc_host.sv
}

mkdir -p "$build/unit_output" "$build/unit_host"
build_top >"$build/build_top.log" 2>&1 &
top_pid=$!
failed_builds=()
build_output >"$build/build_output.log" 2>&1 || failed_builds+=(output)
build_host >"$build/build_host.log" 2>&1 || failed_builds+=(host)
wait "$top_pid" || failed_builds+=(top)
for part in "${failed_builds[@]}"; do
  tail -n 40 "$build/build_$part.log"
  echo "coverage: $part build failed"
done
if ((${#failed_builds[@]})); then
  echo "0 passed, ${#failed_builds[@]} failed"
  exit 1
fi
echo "coverage: built in $((SECONDS - start)) s"

# a run passes when it exits cleanly and writes coverage data
run_one() {
  local name=$1 test=$2 vectors=$3 seed=$4 dat=$build/dat/$1.dat run=$build/runs/$1
  mkdir -p "$run"
  case $name in
    ldpc_unit_output)
      "$build/unit_output/obj/tb_output" +vectors="$build/unit_output/vectors.txt" \
        +verilator+coverage+file+"$dat"
      ;;
    ldpc_unit_host)
      "$build/unit_host/obj/tb_ldpc_host" +vectors="$build/unit_host/vectors.txt" \
        +verilator+coverage+file+"$dat"
      ;;
    *)
      # the model writes coverage.dat into its working folder
      (cd "$run" && bash "$root/dv/ldpc/run_top.sh" "$build/top" 64 "$test" "$vectors" "$seed") &&
        mv "$run/coverage.dat" "$dat"
      ;;
  esac >"$build/logs/$name.log" 2>&1 &&
    grep -qE '^[0-9]+ passed, 0 failed$' "$build/logs/$name.log" && [[ -s $dat ]] &&
    touch "$build/logs/$name.pass" || rm -f "$dat"
}

# the 64-lane top-level entries of the test list with their own arguments
mapfile -t runs < <(echo "ldpc_unit_output" && echo "ldpc_unit_host" &&
  awk -F'|' '$2 ~ /run_top\.sh/ {
    split($2, f, " "); gsub(/ /, "", $1)
    if (f[4] == 64) print $1, f[5], f[6], f[7]
  }' "$list")
if ((${#runs[@]} < 3)); then
  echo "coverage: no 64-lane top-level test in $list"
  exit 1
fi
for entry in "${runs[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  read -r name test vectors seed <<<"$entry"
  run_one "$name" "${test:-}" "${vectors:--}" "${seed:-1}" &
done
wait

for entry in "${runs[@]}"; do
  name=${entry%% *}
  if [[ -f $build/logs/$name.pass ]]; then
    status=pass
  elif grep -qx "$name" "$(dirname "$list")/known_failures.txt" 2>/dev/null; then
    status=known
  else
    status=FAIL
  fi
  echo "$name $status" >>"$build/status.txt"
done

# merge and report
if compgen -G "$build/dat/*.dat" >/dev/null; then
  verilator_coverage --write "$build/merged.dat" "$build"/dat/*.dat || exit 1
  verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" >/dev/null ||
    exit 1
else
  : >"$build/merged.dat"
fi
echo "coverage: ran in $((SECONDS - start)) s"
PYTHONPATH="$root/scripts" exec python3 - "$build/merged.dat" "$build/status.txt" rtl/ldpc/sop_ldpc_top.f \
  dv/ldpc/coverage/exclusions.txt dv/ldpc/tb/sop_ldpc_tb_cover.sv 90 <<'PYTHON'
import os
import re
import sys

from coverage_points import figure, lines_of, select_lines

dat_path, status_path, file_list, exclusion_path, cover_file = sys.argv[1:6]
target = float(sys.argv[6])
passed, problems = 0, []


def check(ok, problem):
    global passed
    if ok:
        passed += 1
    else:
        problems.append(problem)


# runs
print(f"\n{'run':<28} status")
for line in open(status_path):
    name, status = line.split()
    label = {"pass": "pass", "known": "known issue, no data"}.get(status, "FAIL, no data")
    print(f"{name:<28} {label}")
    check(status != "FAIL", f"coverage: {name} failed")


# exclusions: file | selector | reason
rules, cover_rules = [], set()
for number, line in enumerate(open(exclusion_path), 1):
    line = line.strip()
    if not line or line.startswith("#"):
        continue
    fields = [field.strip() for field in line.split("|")]
    if len(fields) != 3 or not all(fields):
        problems.append(f"{exclusion_path}:{number}: expected 'file | selector | reason'")
        continue
    if fields[1].startswith("cover "):
        cover_rules.add(fields[1].split()[1])
        continue
    chosen = select_lines(fields[0], fields[1]) if os.path.isfile(fields[0]) else set()
    if not chosen:
        problems.append(f"{exclusion_path}:{number}: '{fields[1]}' selects nothing in {fields[0]}")
        continue
    rules.append((f"{exclusion_path}:{number}", fields[0], chosen))
line_rules = {}
for _, path, chosen in rules:
    line_rules.setdefault(path, set()).update(chosen)


# counts summed over instances and runs; a branch arm stands for the lines of
# its body and is excluded with its first line
files = [line.strip() for line in open(file_list) if line.strip()]
lines, branches, points, used, records = {}, {}, {}, set(), 0
for number, record in enumerate(open(dat_path), 1):
    record = record.strip()
    match = re.fullmatch(r"C '(.*)' (\d+)", record)
    if not match:
        if record and not record.startswith("#"):
            problems.append(f"{dat_path}:{number}: unparsed line")
        continue
    point = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
    count, path = int(match.group(2)), point["f"]
    records += 1
    if point["t"] == "user" and path == cover_file:
        points[point["o"]] = points.get(point["o"], 0) + count
    if path not in files or point["t"] not in ("line", "branch"):
        continue
    excluded = line_rules.get(path, set())
    for n in lines_of(point):
        if n in excluded:
            used.add((path, n))
        else:
            lines[(path, n)] = lines.get((path, n), 0) + count
    if point["t"] == "branch" and lines_of(point)[0] not in excluded:
        key = (path, point["l"], point["n"], point["o"])
        branches[key] = branches.get(key, 0) + count
for where, path, chosen in rules:
    if records and not any((path, n) in used for n in chosen):
        problems.append(f"{where}: excludes no coverage point of {path}")


print(f"\n{'file':<40} {'lines':>18} {'branches':>18}")
for path in files + [None]:
    rows = [figure(lines, path), figure(branches, path)]
    if path and not rows[0][1] and not rows[1][1]:
        continue
    cells = [f"{hit:>5}/{total:<5} {share:5.1f}%" for hit, total, share in rows]
    print(f"{path or 'total':<40} {cells[0]} {cells[1]}")
line_total, branch_total = figure(lines)[2], figure(branches)[2]
check(line_total >= target, f"coverage: lines {line_total:.1f}%, under {target:.0f}%")
check(branch_total >= target, f"coverage: branches {branch_total:.1f}%, under {target:.0f}%")

print(f"\n{'cover point':<28} {'hits':>9}")
for name in sorted(points):
    print(f"{name:<28} {points[name]:>9}{'  excluded' if name in cover_rules else ''}")
for name in sorted(cover_rules - set(points)):
    problems.append(f"excluded cover point {name} does not exist")
missed = sorted(name for name, count in points.items() if count == 0 and name not in cover_rules)
check(points and not missed,
      f"coverage: cover points never hit: {' '.join(missed) if points else 'no data'}")

print()
for problem in problems:
    print(problem)
print(f"{passed} passed, {len(problems)} failed")
sys.exit(1 if problems else 0)
PYTHON
