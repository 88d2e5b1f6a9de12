#!/usr/bin/env bash
# usage: dv/ldpc/unit/core/run.sh <build-dir>
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
build=$(realpath -m "${1:-$root/build/ldpc/unit/core}")
mkdir -p "$build"
cd "$root" || exit 1

verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 -CFLAGS -O0 +define+SOP_LDPC_LANES=32 \
  --top-module tb_core -Mdir "$build/obj" -o tb_core \
  rtl/ldpc/sop_ldpc_pkg.sv rtl/ldpc/sop_ldpc_tables_pkg.sv \
  rtl/sop_ram_1r1w.sv rtl/sop_clock_gate.sv \
  rtl/ldpc/sop_ldpc_core_replay.sv rtl/ldpc/sop_ldpc_core.sv \
  "$here/tb_core_pkg.sv" "$here/tb_core_graph.sv" "$here/tb_core_shift.sv" \
  "$here/tb_core_lanes.sv" "$here/tb_core.sv" >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

"$build/obj/tb_core" >"$build/sim.log" 2>&1
status=$?
grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
[ "$status" -eq 0 ] && [ "${summary#* passed, }" = "0 failed" ]
