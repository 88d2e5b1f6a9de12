#!/usr/bin/env bash
# usage: scripts/run_ldpc_formal.sh <build-dir>
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/ldpc}" && cd "${1:-$root/build/ldpc}" && pwd)/formal
mkdir -p "$build"

source "$root/scripts/formal_checks.sh"

core_dir="$root/dv/ldpc/formal/core_scoreboard"
core_sby="$core_dir/core_scoreboard.sby"
core_cycles=$(sed -nE 's/.*localparam int CYCLES = ([0-9]+);.*/\1/p' "$core_dir/tb_core_scoreboard.sv")

check ldpc_core_scoreboard \
  "bounded, depth $(sby_option "$core_sby" depth bmc) half-cycle steps, LANES = 32, 68 columns" \
  300 'DONE \(PASS' \
  bash "$core_dir/run.sh" "$build" bmc

check ldpc_core_scoreboard_cover \
  "$(sby_option "$core_sby" mode cover), depth $(sby_option "$core_sby" depth cover) half-cycle steps, three layers in flight and a write-back reached" \
  180 'DONE \(PASS' \
  bash "$core_dir/run.sh" "$build" cover

check ldpc_core_scoreboard_sva \
  "Verilator concurrent assertions, ${core_cycles} random cycles, LANES = 32" \
  240 '^PASS$' \
  bash "$core_dir/run.sh" "$build" sim

summary
