#!/usr/bin/env bash
# usage: dv/ldpc/run_top.sh <build-dir> <lanes> <test> <vectors-file | case-name | -> [seed]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "$1")
lanes=$2
test=$3
vectors=${4:--}
seed=${5:-1}
obj="$build/lanes$lanes"
model="$obj/Vsop_ldpc_tb_top"
mkdir -p "$build"

# degrees of the base-graph rows and the lifting sizes, from py3gpp
graph="$build/graph.txt"
(
  flock 9
  if [ ! -s "$graph" ]; then
    python3 "$root/dv/ldpc/model/write_graph.py" "$graph.tmp"
    mv "$graph.tmp" "$graph"
  fi
) 9>"$build/graph.lock"

# a case name is turned into vectors by the reference model
args=(+TEST="$test" +SEED="$seed" +GRAPH="$graph" +verilator+rand+reset+2 +verilator+seed+"$seed")
if [ "$vectors" != "-" ]; then
  if [ ! -f "$vectors" ]; then
    case_file="$root/dv/ldpc/tests/cases/$vectors.txt"
    generator="$root/dv/ldpc/model/gen_vectors.py"
    if [ ! -f "$case_file" ] || [ ! -f "$generator" ]; then
      echo "$test: no vector file, case file or generator for '$vectors'"
      echo "0 passed, 1 failed"
      exit 1
    fi
    out="$build/vectors/$vectors-lanes$lanes-seed$seed.txt"
    mkdir -p "$build/vectors"
    (
      flock 9
      if [ ! -s "$out" ] || [ -n "$(find "$case_file" "$root/dv/ldpc/model" -newer "$out" 2>/dev/null)" ]; then
        python3 "$generator" --case "$case_file" --out "$out.tmp" --lanes "$lanes" --seed "$seed"
        mv "$out.tmp" "$out"
      fi
    ) 9>"$out.lock"
    vectors=$out
  fi
  args+=(+VECTORS="$(realpath "$vectors")")
fi

# one build per lanes value, rebuilt when a source is newer; the lock serializes parallel runs
sources=$(sed "s|^|$root/|" "$root/rtl/ldpc/sop_ldpc_top.f" "$root/dv/ldpc/tb/tb.f")
(
  flock 9
  if [ ! -x "$model" ] || [ -n "$(find $sources -newer "$model" 2>/dev/null)" ]; then
    mkdir -p "$obj"
    start=$SECONDS
    if ! (cd "$root" && verilator --binary --timing --assert -Wall \
      --x-assign unique --x-initial unique --timescale 1ns/100fs \
      +define+SOP_LDPC_LANES="$lanes" --top-module sop_ldpc_tb_top -j 2 \
      --Mdir "$obj" \
      -f rtl/ldpc/sop_ldpc_top.f -f dv/ldpc/tb/tb.f) >"$obj/build.log" 2>&1; then
      rm -f "$model"
      grep -E '%Error' "$obj/build.log" | head -20
      tail -20 "$obj/build.log"
      echo "$test: build failed"
      exit 1
    fi
    echo "built lanes $lanes in $((SECONDS - start)) s" | tee -a "$obj/build.log"
  fi
) 9>"$build/lanes$lanes.lock"

exec "$model" "${args[@]}"
