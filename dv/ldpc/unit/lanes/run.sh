#!/usr/bin/env bash
# usage: dv/ldpc/unit/lanes/run.sh <build-dir>
set -uo pipefail
root=$(cd "$(dirname "$0")/../../../.." && pwd)
build=$(realpath -m "${1:-$root/build/ldpc/unit/lanes}")
mkdir -p "$build"
cd "$root" || exit 1

# A reduced build of 32 lanes, started from random flop and memory contents. The package
# holds the constants of every unit, so its unused parameters are not reported, and the
# C++ is compiled without optimization because the build takes most of the run time.
verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" --top-module tb_lanes -Mdir "$build/obj" -o tb_lanes \
  --x-assign unique --x-initial unique +define+SOP_LDPC_LANES=32 \
  rtl/ldpc/sop_ldpc_pkg.sv rtl/sop_ram_1r1w.sv rtl/sop_ram_1rw.sv rtl/sop_clock_gate.sv \
  rtl/ldpc/sop_ldpc_lane_ripple.sv rtl/ldpc/sop_ldpc_lane_less.sv rtl/ldpc/sop_ldpc_lane_select.sv \
  rtl/ldpc/sop_ldpc_lane.sv rtl/ldpc/sop_ldpc_lanes_group.sv rtl/ldpc/sop_ldpc_lanes.sv \
  dv/ldpc/unit/lanes/tb_lanes_ref_pkg.sv dv/ldpc/unit/lanes/tb_lanes.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

"$build/obj/tb_lanes" +verilator+seed+7 +verilator+rand+reset+2 >"$build/sim.log" 2>&1
status=$?
grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
[ "$status" -eq 0 ] && [ "${summary#* passed, }" = "0 failed" ]
