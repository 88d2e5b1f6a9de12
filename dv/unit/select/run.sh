#!/usr/bin/env bash
# usage: dv/unit/select/run.sh <build-dir>
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "${1:-build}" && cd "${1:-build}" && pwd)/unit_select
mkdir -p "$build"
cd "$root"

total_passed=0
total_failed=0

# name, top, verilator options, sources
run_one() {
  local name=$1
  local top=$2
  local options=$3
  shift 3
  local dir="$build/$name"
  local log="$build/$name.log"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 \
    --top-module "$top" $options -Mdir "$dir" -o sim "$@" >"$log" 2>&1; then
    echo "$name: build failed, see $log"
    total_failed=$((total_failed + 1))
    return
  fi
  local summary
  summary=$("$dir/sim" 2>&1 | tee "$build/$name.out" | grep -E '^[a-z_]+( L=[0-9]+)?: [0-9]+ passed, [0-9]+ failed$')
  if [ -z "$summary" ]; then
    echo "$name: no result, see $build/$name.out"
    total_failed=$((total_failed + 1))
    return
  fi
  echo "$name: ${summary#*: }"
  local passed failed
  passed=$(echo "$summary" | sed -E 's/.*: ([0-9]+) passed.*/\1/')
  failed=$(echo "$summary" | sed -E 's/.* ([0-9]+) failed$/\1/')
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
}

net=(rtl/sop_select_net.sv dv/unit/select/tb_select_net.sv)
unit=(rtl/sop_pkg.sv rtl/sop_select_net.sv rtl/sop_select.sv dv/unit/select/tb_select.sv)

run_one net_l8 tb_select_net "-GL=8 -GPIPE_AFTER=4" "${net[@]}"
run_one net_l8_comb tb_select_net "-GL=8 -GPIPE_AFTER=0 -GSEED=2" "${net[@]}"
run_one net_l4 tb_select_net "-GL=4 -GPIPE_AFTER=0" "${net[@]}"
run_one net_l4_reg tb_select_net "-GL=4 -GPIPE_AFTER=5 -GSEED=3" "${net[@]}"
run_one select tb_select "" "${unit[@]}"

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
