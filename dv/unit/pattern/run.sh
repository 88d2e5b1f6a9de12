#!/bin/sh
# usage: run.sh <build-dir>
set -u
build=${1:?build directory}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

python3 "$here/gen_vectors.py" "$build/vectors.txt" || exit 1

cd "$root" || exit 1
verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 \
  --top-module tb_pattern -Mdir "$build/obj" -o tb_pattern \
  rtl/sop_pkg.sv rtl/sop_tables_pkg.sv rtl/sop_pattern_pkg.sv rtl/sop_ram_1r1w.sv rtl/sop_clock_gate.sv \
  rtl/sop_pattern_eligible.sv rtl/sop_pattern_setup.sv rtl/sop_pattern_stream.sv \
  rtl/sop_pattern.sv "$here/tb_pattern.sv" >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

"$build/obj/tb_pattern" +vectors="$build/vectors.txt" >"$build/sim.log" 2>&1
status=$?
grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
case "$summary" in
*" passed, 0 failed") [ "$status" -eq 0 ] && exit 0 ;;
esac
exit 1
