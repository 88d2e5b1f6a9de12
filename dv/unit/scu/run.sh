#!/usr/bin/env bash
# usage: run.sh <build-dir>
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="$(mkdir -p "${1:-$root/build/scu}" && cd "${1:-$root/build/scu}" && pwd)"

python3 "$here/gen_scu_vectors.py" "$build/vectors"

verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 \
  --top-module tb_scu --Mdir "$build/obj" -o tb_scu \
  "$root/rtl/sop_pkg.sv" \
  "$root/rtl/sop_ram_1r1w.sv" \
  "$root/rtl/sop_clock_gate.sv" \
  "$root/rtl/sop_scu_pe_adder.sv" \
  "$root/rtl/sop_scu_pe_output.sv" \
  "$root/rtl/sop_scu_pe.sv" \
  "$root/rtl/sop_scu_llrmem.sv" \
  "$root/rtl/sop_scu_psum.sv" \
  "$root/rtl/sop_scu.sv" \
  "$here/tb_scu.sv" >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

status=0
"$build/obj/tb_scu" +VEC_DIR="$build/vectors" | tee "$build/sim.log" || status=$?
if [[ $status -ne 0 ]] && ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$build/sim.log"; then
  # an assertion stopped the simulation before the summary
  echo "0 passed, 1 failed"
fi
exit "$status"
