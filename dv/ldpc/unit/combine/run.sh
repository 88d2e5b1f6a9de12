#!/usr/bin/env bash
# usage: dv/ldpc/unit/combine/run.sh <build-dir>
set -uo pipefail
root=$(cd "$(dirname "$0")/../../../.." && pwd)
build=$(realpath -m "${1:-$root/build/ldpc/unit/combine}")
mkdir -p "$build"
cd "$root" || exit 1

python3 dv/ldpc/unit/combine/gen_vectors.py "$build/vectors.txt" --seed "${SEED:-1}" || {
  echo "0 passed, 1 failed"
  exit 1
}

# the C++ compile takes most of the run, so the model is compiled without optimization
verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 -MAKEFLAGS "OPT_FAST=-O0" --top-module tb_combine \
  -Mdir "$build/obj" -o tb_combine \
  rtl/ldpc/sop_ldpc_pkg.sv rtl/sop_ram_1r1w.sv rtl/sop_ram_1rw.sv rtl/sop_clock_gate.sv \
  rtl/ldpc/sop_ldpc_ratercv_transpose.sv rtl/ldpc/sop_ldpc_ratercv_request.sv rtl/ldpc/sop_ldpc_ratercv.sv \
  rtl/ldpc/sop_ldpc_harq_touch.sv rtl/ldpc/sop_ldpc_harq_load.sv rtl/ldpc/sop_ldpc_harq.sv \
  dv/ldpc/unit/combine/tb_combine.sv >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

"$build/obj/tb_combine" +vectors="$build/vectors.txt" >"$build/sim.log" 2>&1
status=$?
grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
[ "$status" -eq 0 ] && [ "${summary#* passed, }" = "0 failed" ]
