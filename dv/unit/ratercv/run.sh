#!/usr/bin/env bash
# usage: dv/unit/ratercv/run.sh [build folder]
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build}")/ratercv
mkdir -p "$build"

python3 "$root/dv/unit/ratercv/gen_vectors.py" "$build/vectors.txt" --seed "${SEED:-1}" || {
  echo "0 passed, 1 failed"
  exit 1
}

verilator --binary --timing --assert --timescale 1ns/1ps -Wall -Wno-fatal -Wno-BLKSEQ -j 2 \
  --top-module tb_sop_ratercv --Mdir "$build/obj" -o tb_sop_ratercv \
  "$root/rtl/sop_pkg.sv" "$root/rtl/sop_tables_pkg.sv" "$root/rtl/sop_ram_1r1w.sv" \
  "$root/rtl/sop_ratercv.sv" "$root/dv/unit/ratercv/tb_sop_ratercv.sv" \
  >"$build/verilator.log" 2>&1 || { cat "$build/verilator.log"; echo "0 passed, 1 failed"; exit 1; }

if ! "$build/obj/tb_sop_ratercv" +vectors="$build/vectors.txt" | tee "$build/sim.log"; then
  # an assertion stops the run before the testbench prints its summary
  grep -qE '^[0-9]+ passed, [0-9]+ failed' "$build/sim.log" || echo "0 passed, 1 failed"
  exit 1
fi
grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/sim.log" | tail -n 1
