#!/usr/bin/env bash
# usage: scripts/run_formal.sh <build-dir>
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build}" && cd "${1:-$root/build}" && pwd)/formal
mkdir -p "$build"

source "$root/scripts/formal_checks.sh"

net_sby="$root/dv/formal/select_net/select_net.sby"
own_sby="$root/dv/formal/ownership/ownership.sby"
order_sby="$root/dv/formal/host_order/host_order.sby"
walk_sby="$root/dv/formal/scu_progress/scu_progress.sby"
order_depth=$(sed -nE 's/.*parameter int DESC_QUEUE_DEPTH = ([0-9]+).*/\1/p' "$root/dv/formal/host_order/host_order_formal.sv")
cycles=$(sed -nE 's/.*localparam int CYCLES = ([0-9]+);.*/\1/p' "$root/dv/formal/ownership/tb_ownership.sv")
scu_cycles=$(sed -nE 's/.*localparam int CYCLES = ([0-9]+);.*/\1/p' "$root/dv/formal/ownership/tb_ownership_scu.sv")

check select_net \
  "$(sby_option "$net_sby" mode), depth $(sby_option "$net_sby" depth), L = 4, 4-bit metrics" \
  240 'DONE \(PASS' \
  bash "$root/dv/formal/select_net/run.sh" "$build"

check ownership \
  "$(sby_option "$own_sby" mode prove) by k-induction, depth $(sby_option "$own_sby" depth prove) half-cycle steps, N = 32" \
  180 'DONE \(PASS' \
  bash "$root/dv/formal/ownership/run.sh" "$build" prove

check ownership_cover \
  "$(sby_option "$own_sby" mode cover), depth $(sby_option "$own_sby" depth cover) half-cycle steps, shared-row reads reached" \
  180 'DONE \(PASS' \
  bash "$root/dv/formal/ownership/run.sh" "$build" cover

check ownership_sva \
  "Verilator concurrent assertions, ${cycles} random cycles" \
  240 '^PASS$' \
  bash "$root/dv/formal/ownership/run.sh" "$build" sim

check ownership_scu \
  "Verilator, sop_scu and sop_pathmem against eager-copy versions, ${scu_cycles} random cycles, N = 32 to 512" \
  240 '^PASS$' \
  bash "$root/dv/formal/ownership/run.sh" "$build" scu

check host_order \
  "$(sby_option "$order_sby" mode prove) by k-induction, depth $(sby_option "$order_sby" depth prove) half-cycle steps, descriptor queue of ${order_depth}" \
  300 'DONE \(PASS' \
  bash "$root/dv/formal/host_order/run.sh" "$build" prove

check host_order_cover \
  "$(sby_option "$order_sby" mode cover), depth $(sby_option "$order_sby" depth cover) half-cycle steps, every kind of result and a full host" \
  180 'DONE \(PASS' \
  bash "$root/dv/formal/host_order/run.sh" "$build" cover

for task in n32 n64; do
  check "scu_progress_$task" \
    "$(sby_option "$walk_sby" mode prove) by k-induction, depth $(sby_option "$walk_sby" depth prove) cycles, N = ${task#n}" \
    300 'DONE \(PASS' \
    bash "$root/dv/formal/scu_progress/run.sh" "$build" "$task"
done

summary
