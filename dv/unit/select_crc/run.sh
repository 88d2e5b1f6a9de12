#!/usr/bin/env bash
# usage: run.sh <build-dir>
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="$(mkdir -p "${1:-$root/build/select_crc}" && cd "${1:-$root/build/select_crc}" && pwd)"

python3 "$here/gen_tie_cases.py" "$build/vectors.txt"

verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 \
  --top-module tb_select_crc --Mdir "$build/obj" -o tb_select_crc \
  "$root/rtl/sop_pkg.sv" \
  "$root/rtl/sop_tables_pkg.sv" \
  "$root/rtl/sop_select_net.sv" \
  "$root/rtl/sop_select.sv" \
  "$root/rtl/sop_crc.sv" \
  "$here/tb_select_crc.sv" >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

status=0
"$build/obj/tb_select_crc" +VECTORS="$build/vectors.txt" | tee "$build/sim.log" || status=$?
if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$build/sim.log"; then
  # an assertion stopped the simulation before the summary
  echo "0 passed, 1 failed"
  exit 1
fi
if grep -qE '^[0-9]+ passed, [1-9][0-9]* failed' "$build/sim.log"; then
  status=1
fi
exit "$status"
