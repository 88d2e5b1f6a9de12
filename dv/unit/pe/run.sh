#!/usr/bin/env bash
# usage: dv/unit/pe/run.sh <build-dir>
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build/unit/pe}")
mkdir -p "$build"
cd "$root" || exit 1

verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 --top-module tb_pe -Mdir "$build/obj" -o tb_pe \
  rtl/sop_pkg.sv rtl/sop_scu_pe_adder.sv rtl/sop_scu_pe_output.sv rtl/sop_scu_pe.sv \
  dv/unit/pe/tb_pe.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

"$build/obj/tb_pe" >"$build/sim.log" 2>&1
status=$?
grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
[ "$status" -eq 0 ] && [ "${summary#* passed, }" = "0 failed" ]
