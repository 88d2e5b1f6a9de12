#!/usr/bin/env bash
# usage: scripts/run_mutants.sh <build-dir> [id ...]
# Applies each row of dv/mutants/mutants.tsv, a deliberate test bug, to its own copy
# of rtl/ and dv/ and runs the row's test there. A mutant counts as passed when the
# test fails by its checks, assertions or cycle watchdog. A build error, a missing
# line or a wall-clock time-out is not a kill. A survivor passes when its eqy proof in
# dv/mutants/<id>.eqy holds on this run, or when the table waives it with a reason.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
jobs=${MUTANT_JOBS:-4}
limit=${MUTANT_TIMEOUT:-900}
max_waivers=2

row() {
  awk -F'\t' -v id="$1" '$1 == id' "$table"
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1/build"
  cp -r "$root/rtl" "$root/dv" "$1/"
}

# runs one test of dv/tests.list in a copy and prints passed, failed, timeout or build error
run_test() {
  local dir=$1 test=$2 log=$3
  local command status
  command=$(awk -F'|' -v name="$test" '{gsub(/^ +| +$/, "", $1)} $1 == name {print $2}' "$dir/dv/tests.list")
  if [[ -z $command ]]; then
    echo "no such test" >"$log"
    echo "no such test"
    return
  fi
  (cd "$dir" && SOP_BUILD=$dir/build timeout -k 10 "$limit" bash -c "$command") >"$log" 2>&1
  status=$?
  if ((status == 124 || status == 137)); then
    echo "timeout"
  elif grep -q "build failed" "$log" || [[ -z $(find "$dir/build" -type f -perm -u+x -print -quit) ]]; then
    echo "build error"
  elif ((status != 0)); then
    echo "failed"
  else
    echo "passed"
  fi
}

# the tests without a fault, sharing one copy so that top-level tests share one build
run_clean() {
  local build=$1 dir=$1/clean test result
  shift
  copy_tree "$dir"
  for test in "$@"; do
    result=$(run_test "$dir" "$test" "$dir/$test.log")
    mkdir -p "$build/clean-$test"
    cp "$dir/$test.log" "$build/clean-$test/test.log"
    echo "$result" >"$build/clean-$test/result"
  done
}

run_mutant() {
  local build=$1 id=$2
  local dir=$build/$id
  local file line old new test result
  IFS=$'\t' read -r _ _ file line _ old new test _ < <(row "$id")
  copy_tree "$dir"

  # apply the fault
  if ! python3 - "$dir/$file" "$line" "$old" "$new" <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if number > len(lines) or old not in lines[number - 1]:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
EOF
    echo "line gone" >"$dir/result"
    return
  fi

  # a mutant that breaks lint does not build
  if ! (cd "$dir" && verilator --lint-only -Wall --top-module sop_top -f rtl/sop_top.f) \
    >"$dir/lint.log" 2>&1; then
    echo "build error" >"$dir/result"
    return
  fi

  result=$(run_test "$dir" "$test" "$dir/test.log")
  case $result in
  failed) result=killed ;;
  passed) result=survived ;;
  esac

  # a survivor with an equivalence proof in dv/mutants/<id>.eqy is proved again here
  if [[ $result == survived && -f $dir/dv/mutants/$id.eqy ]]; then
    ln -s "$root" "$dir/gold"
    if (cd "$dir" && timeout -k 10 "$limit" eqy -f "dv/mutants/$id.eqy" -d eqy) >"$dir/eqy.log" 2>&1; then
      result=equivalent
    fi
  fi
  echo "$result" >"$dir/result"
}

# the first failure the test reported
reason() {
  local log=$1/test.log line
  [[ -f $log ]] || return
  line=$(grep -m1 -E 'Assertion failed|%Fatal|%Error|error:|over the bound|watchdog' "$log")
  [[ -n $line ]] || line=$(grep -E '[1-9][0-9]* failed' "$log" | tail -n 1)
  echo "${line:0:90}"
}

case ${1:-} in
--clean)
  shift
  run_clean "$@"
  exit 0
  ;;
--mutant)
  run_mutant "$2" "$3"
  exit 0
  ;;
esac

build=$(realpath -m "${1:-build}")/mutants
shift || true
mkdir -p "$build"

mapfile -t ids < <(awk -F'\t' '!/^#/ && $1 != "id" && NF {print $1}' "$table")
if (($#)); then
  ids=("$@")
fi

waivers=$(awk -F'\t' '!/^#/ && $1 != "id" && $9 != ""' "$table" | wc -l)
if ((waivers > max_waivers)); then
  echo "$waivers waivers in the table, at most $max_waivers allowed"
  exit 1
fi

# every test also runs without a fault, since a test that fails anyway kills nothing
mapfile -t tests < <(for id in "${ids[@]}"; do row "$id" | cut -f8; done | sort -u)
top_tests=()
jobs_list=()
for test in "${tests[@]}"; do
  if [[ $test == top_* ]]; then
    top_tests+=("$test")
  else
    jobs_list+=("--clean $build/unit-$test $test")
  fi
done
if ((${#top_tests[@]})); then
  jobs_list=("--clean $build/top ${top_tests[*]}" "${jobs_list[@]}")
fi

# top-level and select runs take longest, so they start first
for id in "${ids[@]}"; do
  [[ $(row "$id" | cut -f8) =~ ^(top_|unit_select) ]] && jobs_list+=("--mutant $build $id")
done
for id in "${ids[@]}"; do
  [[ $(row "$id" | cut -f8) =~ ^(top_|unit_select) ]] || jobs_list+=("--mutant $build $id")
done

printf '%s\n' "${jobs_list[@]}" | xargs -P "$jobs" -L 1 bash "$0"

for test in "${tests[@]}"; do
  result=$(cat "$build/top/clean-$test/result" "$build/unit-$test/clean-$test/result" 2>/dev/null || true)
  if [[ $result != passed ]]; then
    echo "$test fails without a fault (${result:-not run}), so its mutants are not judged"
  fi
done

passed=0
failed=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ unit file line class _ _ test waiver < <(row "$id")
  result=$(cat "$build/$id/result" 2>/dev/null || echo "not run")
  clean=$(cat "$build/top/clean-$test/result" "$build/unit-$test/clean-$test/result" 2>/dev/null || true)
  note=""
  if [[ $clean != passed ]]; then
    result="not judged"
  fi
  case $result in
  killed)
    passed=$((passed + 1))
    note=$(reason "$build/$id")
    ;;
  equivalent)
    passed=$((passed + 1))
    note=$waiver
    ;;
  survived)
    if [[ -n $waiver ]]; then
      result="survived, waived"
      passed=$((passed + 1))
      note=$waiver
    else
      failed=$((failed + 1))
    fi
    ;;
  *)
    failed=$((failed + 1))
    ;;
  esac
  printf '%-4s %-8s %-26s %-5s %-9s %-20s %-17s %s\n' \
    "$id" "$unit" "${file#rtl/}" "$line" "$class" "$test" "$result" "$note"
done

echo "$passed passed, $failed failed"
((failed == 0))
