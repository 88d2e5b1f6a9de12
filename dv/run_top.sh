#!/usr/bin/env bash
# usage: dv/run_top.sh <build-dir> <test> [vectors] [seed]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "$1")
test=$2
vectors=${3:-}
seed=${4:-1}
model="$build/obj_tb/Vsop_tb_top"

# one build serves every test, rebuilt when a source is newer
sources=$(sed "s|^|$root/|" "$root/rtl/sop_top.f" "$root/dv/tb/tb.f")
if [ ! -x "$model" ] || [ -n "$(find $sources -newer "$model" 2>/dev/null)" ]; then
  mkdir -p "$build"
  (cd "$root" && verilator --binary --timing --assert -Wall \
    --x-assign unique --x-initial unique --timescale 1ns/100fs \
    --top-module sop_tb_top -j 2 \
    --Mdir "$build/obj_tb" \
    -f rtl/sop_top.f -f dv/tb/tb.f) >"$build/build_tb.log" 2>&1 || {
    tail -40 "$build/build_tb.log"
    echo "$test: build failed"
    exit 1
  }
fi

args=(+TEST="$test" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed")
if [ -n "$vectors" ]; then
  args+=(+VECTORS="$(realpath "$vectors")")
fi
exec "$model" "${args[@]}"
