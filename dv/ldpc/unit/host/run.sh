#!/usr/bin/env bash
# usage: dv/ldpc/unit/host/run.sh <build-dir>
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
build=$(realpath -m "${1:?build directory}")/unit_host
mkdir -p "$build"
cd "$root" || exit 1

sources=(rtl/ldpc/sop_ldpc_pkg.sv rtl/ldpc/sop_ldpc_tables_pkg.sv rtl/sop_ram_1r1w.sv
  rtl/sop_clock_gate.sv rtl/sop_fifo.sv rtl/ldpc/sop_ldpc_host_setup.sv rtl/ldpc/sop_ldpc_host_seq.sv
  rtl/ldpc/sop_ldpc_host_result.sv rtl/ldpc/sop_ldpc_host_regs.sv rtl/ldpc/sop_ldpc_host.sv
  "$here/tb_ldpc_host.sv")

# The shipped width, and a reduced one at which lifting sizes above the lanes are rejected.
# The two builds run side by side with one compiler job each; the testbench compiles
# without optimization because it runs for well under a second.
widths=(384 64)

build_one() {
  local lanes=$1 run=$build/lanes$1
  mkdir -p "$run"
  python3 "$here/gen_vectors.py" "$run/vectors.txt" --lanes "$lanes" --seed "${SEED:-1}" \
    >"$run/vectors.log" 2>&1 || return 1
  verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-DECLFILENAME -j 1 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" +define+SOP_LDPC_LANES="$lanes" \
    --top-module tb_ldpc_host -Mdir "$run/obj" -o tb_ldpc_host "${sources[@]}" >"$run/build.log" 2>&1
}

pids=()
for lanes in "${widths[@]}"; do
  build_one "$lanes" &
  pids+=($!)
done

passed=0
failed=0
for i in "${!widths[@]}"; do
  lanes=${widths[$i]}
  run=$build/lanes$lanes
  if ! wait "${pids[$i]}"; then
    cat "$run/vectors.log" "$run/build.log" 2>/dev/null | tail -n 30
    failed=$((failed + 1))
    continue
  fi
  "$run/obj/tb_ldpc_host" +vectors="$run/vectors.txt" >"$run/sim.log" 2>&1
  status=$?
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$|^- ' "$run/sim.log" | sed "s/^/lanes $lanes: /"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$run/sim.log" | tail -n 1)
  if [ -z "$summary" ]; then
    failed=$((failed + 1))
    continue
  fi
  [ "$status" -eq 0 ] || failed=$((failed + 1))
  passed=$((passed + ${summary%% passed*}))
  rest=${summary#* passed, }
  failed=$((failed + ${rest%% failed*}))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
