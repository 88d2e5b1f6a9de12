#!/usr/bin/env bash
# usage: dv/formal/ownership/run.sh <build-dir> prove|cover|sim|scu
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "${1:-build}" && cd "${1:-build}" && pwd)/formal_ownership
task=${2:-prove}
mkdir -p "$build"

case "$task" in
  prove | cover)
    cd "$here"
    sby -f -d "$build/$task" ownership.sby "$task"
    ;;
  sim)
    verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 \
      --top-module tb_ownership --Mdir "$build/obj" -o tb_ownership \
      "$root/rtl/sop_pkg.sv" \
      "$root/rtl/sop_clock_gate.sv" \
      "$root/rtl/sop_ram_1rw.sv" \
      "$root/rtl/sop_pathmem.sv" \
      "$here/ownership_formal.sv" \
      "$here/tb_ownership.sv"
    "$build/obj/tb_ownership"
    ;;
  scu)
    verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -j 2 \
      --top-module tb_ownership_scu --Mdir "$build/obj_scu" -o tb_ownership_scu \
      "$root/rtl/sop_pkg.sv" \
      "$root/rtl/sop_clock_gate.sv" \
      "$root/rtl/sop_ram_1rw.sv" \
      "$root/rtl/sop_ram_1r1w.sv" \
      "$root/rtl/sop_scu_pe_adder.sv" \
      "$root/rtl/sop_scu_pe_output.sv" \
      "$root/rtl/sop_scu_pe.sv" \
      "$root/rtl/sop_scu_llrmem.sv" \
      "$root/rtl/sop_scu_psum.sv" \
      "$root/rtl/sop_scu.sv" \
      "$root/rtl/sop_pathmem.sv" \
      "$here/tb_ownership_scu.sv"
    "$build/obj_scu/tb_ownership_scu"
    ;;
  *)
    echo "unknown task $task" >&2
    exit 2
    ;;
esac
