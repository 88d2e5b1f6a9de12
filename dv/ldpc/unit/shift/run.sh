#!/usr/bin/env bash
# usage: dv/ldpc/unit/shift/run.sh <build-dir>
set -u

root=$(cd "$(dirname "$0")/../../../.." && pwd)
build=$(realpath -m "${1:-$root/build}")/unit_ldpc_shift
mkdir -p "$build"
cd "$root" || exit 1

# lifting sizes of 3GPP TS 38.212 Table 5.3.2-1
if ! python3 -c 'from py3gpp.nrDLSCHInfo import getZarray
print("\n".join(str(size) for size in sorted(size for row in getZarray() for size in row)))' \
  >"$build/sizes.txt" 2>"$build/sizes.log"; then
  cat "$build/sizes.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# name, verilator options
# The model is compiled without optimization. At -Os the 384-lane build costs about a minute
# of compiler time and saves a few seconds of simulation.
build_one() {
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 -MAKEFLAGS "OPT_FAST=-O0" --top-module tb_shift $2 \
    -Mdir "$build/$1" -o sim rtl/ldpc/sop_ldpc_pkg.sv rtl/ldpc/sop_ldpc_shift_hold.sv \
    rtl/ldpc/sop_ldpc_shift_lane.sv rtl/ldpc/sop_ldpc_shift.sv \
    dv/ldpc/unit/shift/tb_shift.sv >"$build/$1.log" 2>&1
}

declare -A built
build_one lanes64 "+define+SOP_LDPC_LANES=64"
built[lanes64]=$?
build_one lanes384 ""
built[lanes384]=$?

total_passed=0
total_failed=0

for name in lanes64 lanes384; do
  if [ "${built[$name]}" -ne 0 ]; then
    cat "$build/$name.log"
    echo "$name: build failed"
    total_failed=$((total_failed + 1))
    continue
  fi
  "$build/$name/sim" +sizes="$build/sizes.txt" >"$build/$name.out" 2>&1
  status=$?
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/$name.out"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/$name.out" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "$name: no result"
    total_failed=$((total_failed + 1))
    continue
  fi
  echo "$name: $summary"
  passed=${summary%% passed*}
  failed=${summary#* passed, }
  failed=${failed%% failed}
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  if [ "$status" -ne 0 ] && [ "$failed" -eq 0 ]; then
    echo "$name: simulation exited with status $status"
    total_failed=$((total_failed + 1))
  fi
done

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
