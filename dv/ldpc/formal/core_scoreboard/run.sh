#!/usr/bin/env bash
# usage: dv/ldpc/formal/core_scoreboard/run.sh <build-dir> bmc|cover|sim
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
build=$(mkdir -p "${1:-build}" && cd "${1:-build}" && pwd)/formal_core_scoreboard
task=${2:-bmc}
mkdir -p "$build"

case "$task" in
  bmc | cover)
    cd "$here"
    sby -f -d "$build/$task" core_scoreboard.sby "$task"
    ;;
  sim)
    verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 -CFLAGS -O1 \
      +define+SOP_LDPC_LANES=32 \
      --top-module tb_core_scoreboard --Mdir "$build/obj" -o tb_core_scoreboard \
      "$root/rtl/ldpc/sop_ldpc_pkg.sv" \
      "$root/rtl/sop_ram_1r1w.sv" \
      "$root/rtl/sop_clock_gate.sv" \
      "$root/rtl/ldpc/sop_ldpc_core_replay.sv" \
      "$root/rtl/ldpc/sop_ldpc_core.sv" \
      "$here/core_scoreboard_formal.sv" \
      "$here/tb_core_scoreboard.sv"
    "$build/obj/tb_core_scoreboard"
    ;;
  *)
    echo "unknown task $task" >&2
    exit 2
    ;;
esac
