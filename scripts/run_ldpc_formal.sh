#!/usr/bin/env bash
# usage: scripts/run_ldpc_formal.sh <build-dir>
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/ldpc}" && cd "${1:-$root/build/ldpc}" && pwd)/formal
mkdir -p "$build"

passed=0
failed=0

# value of an sby option, optionally for one task
sby_option() {
  local file=$1 key=$2 task=${3:-}
  if [[ -n "$task" ]] && grep -qE "^$task: *$key " "$file"; then
    sed -nE "s/^$task: *$key +//p" "$file" | head -n 1
  else
    sed -nE "s/^$key +//p" "$file" | head -n 1
  fi
}

# check name, description, time limit in seconds, success pattern, command
check() {
  local name=$1 what=$2 limit=$3 pattern=$4
  shift 4
  local log="$build/$name.log"
  local status=0
  timeout "$limit" "$@" >"$log" 2>&1 || status=$?
  if [[ $status -eq 0 ]] && grep -qE "$pattern" "$log"; then
    echo "PASS $name ($what)"
    passed=$((passed + 1))
  else
    if [[ $status -eq 124 ]]; then
      what="$what, timed out after ${limit} s"
    fi
    echo "FAIL $name ($what, log $log)"
    failed=$((failed + 1))
  fi
}

core_dir="$root/dv/ldpc/formal/core_scoreboard"
core_sby="$core_dir/core_scoreboard.sby"
core_cycles=$(sed -nE 's/.*localparam int CYCLES = ([0-9]+);.*/\1/p' "$core_dir/tb_core_scoreboard.sv")

check ldpc_core_scoreboard \
  "bounded, depth $(sby_option "$core_sby" depth bmc) half-cycle steps, LANES = 32, 68 columns" \
  300 'DONE \(PASS' \
  bash "$core_dir/run.sh" "$build" bmc

check ldpc_core_scoreboard_cover \
  "$(sby_option "$core_sby" mode cover), depth $(sby_option "$core_sby" depth cover) half-cycle steps, three layers in flight and a write-back reached" \
  180 'DONE \(PASS' \
  bash "$core_dir/run.sh" "$build" cover

check ldpc_core_scoreboard_sva \
  "Verilator concurrent assertions, ${core_cycles} random cycles, LANES = 32" \
  240 '^PASS$' \
  bash "$core_dir/run.sh" "$build" sim

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
