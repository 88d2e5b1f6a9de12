#!/usr/bin/env bash
# usage: dv/unit/ratercv/run.sh [build folder]
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build}")/ratercv
mkdir -p "$build"

python3 "$root/dv/unit/ratercv/gen_vectors.py" "$build/vectors.txt" --seed "${SEED:-1}"

verilator --binary --timing --assert -Wall -Wno-fatal -j 2 \
  --top-module tb_sop_ratercv --Mdir "$build/obj" -o tb_sop_ratercv \
  "$root/rtl/sop_pkg.sv" "$root/rtl/sop_tables_pkg.sv" "$root/rtl/sop_ram_1r1w.sv" \
  "$root/rtl/sop_ratercv.sv" "$root/dv/unit/ratercv/tb_sop_ratercv.sv" \
  >"$build/verilator.log" 2>&1 || { cat "$build/verilator.log"; echo "0 passed, 1 failed"; exit 1; }

"$build/obj/tb_sop_ratercv" +vectors="$build/vectors.txt" || { echo "simulation failed"; exit 1; }
