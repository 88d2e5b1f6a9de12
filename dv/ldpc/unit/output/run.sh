#!/usr/bin/env bash
# usage: dv/ldpc/unit/output/run.sh <build-dir>
set -uo pipefail
root=$(cd "$(dirname "$0")/../../../.." && pwd)
build=$(realpath -m "${1:-$root/build/ldpc/unit/output}")
mkdir -p "$build"
cd "$root" || exit 1

python3 dv/ldpc/unit/output/gen_vectors.py "$build/vectors.txt" --seed "${SEED:-1}" || {
  echo "0 passed, 1 failed"
  exit 1
}

# the simulation takes well under a second, so the model is compiled without optimization
verilator --binary --timing --assert --timescale 1ns/1ps -Wall -Wno-UNUSEDPARAM -j 2 -MAKEFLAGS "OPT_FAST=-O0" \
  --top-module tb_output -Mdir "$build/obj" -o tb_output \
  rtl/ldpc/sop_ldpc_pkg.sv rtl/ldpc/sop_ldpc_tables_pkg.sv rtl/sop_ram_1rw.sv \
  rtl/ldpc/sop_ldpc_output_crc.sv rtl/ldpc/sop_ldpc_output.sv \
  dv/ldpc/unit/output/tb_output.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

"$build/obj/tb_output" +vectors="$build/vectors.txt" >"$build/sim.log" 2>&1
status=$?
grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
[ "$status" -eq 0 ] && [ "${summary#* passed, }" = "0 failed" ]
