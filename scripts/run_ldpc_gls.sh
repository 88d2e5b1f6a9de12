#!/usr/bin/env bash
# usage: scripts/run_ldpc_gls.sh [build-dir]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-build/ldpc}")
out=$build/gls
netlist=$build/syn/results/asap7/soursop_ldpc/base/1_2_yosys.v
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
lanes=64
cd "$root"

for tool in verilator iverilog vvp python3; do
  command -v "$tool" >/dev/null || { echo "gls: $tool not found"; exit 1; }
done

# the tests below are those of the reduced build, so the netlist must be one
if [ ! -f "$netlist" ]; then
  SOP_LDPC_LANES=$lanes bash syn/run_synth.sh "$build" ldpc
fi
groups=$(grep -oE 'u_lanes\.g_group\[[0-9]+\]' "$netlist" | sort -u | wc -l)
if [ "$groups" -ne $((lanes / 32)) ]; then
  echo "gls: $netlist has $((groups * 32)) lanes, run make synth BLOCK=ldpc SOP_LDPC_LANES=$lanes"
  exit 1
fi

# the library's flops race in Verilator, so its sequential file is replaced there
packages=$(grep '_pkg\.sv$' rtl/ldpc/sop_ldpc_top.f)
logic_cells=$(ls "$cells"/*RVT*.v | grep -v _SEQ_)
all_cells=$(ls "$cells"/*RVT*.v "$cells/empty.v")
macros="dv/gls/fakeregfile_64x64.sv dv/ldpc/gls/fakeregfile_128x64.sv dv/ldpc/gls/fakeram7_64x256.sv
  dv/ldpc/gls/fakeram7_2048x39.sv dv/ldpc/gls/fakeram_256x64.sv"
mkdir -p "$out"

# degrees of the base-graph rows and the lifting sizes
graph=$out/graph.txt
python3 dv/ldpc/model/write_graph.py "$graph"

# top-level testbench on the netlist, rebuilt when an input is newer
model=$out/obj_tb/Vsop_ldpc_tb_top
inputs="$netlist $packages $macros dv/gls/*.sv dv/ldpc/gls/* dv/ldpc/tb/*"
if [ ! -x "$model" ] || [ -n "$(find $inputs -newer "$model")" ]; then
  start=$SECONDS
  rm -f "$model"
  verilator --binary --timing --assert \
    --x-assign unique --x-initial unique --timescale 1ns/100fs \
    +define+SOP_LDPC_LANES=$lanes +define+SOP_LDPC_GLS --top-module sop_ldpc_tb_top -j 2 -Wno-SPECIFYIGN \
    --Mdir "$out/obj_tb" -I"$root/dv/ldpc/gls" \
    $packages $logic_cells "$cells/empty.v" $macros \
    dv/gls/DFFHQx4_ASAP7_75t_R.sv dv/gls/ICGx1_ASAP7_75t_R.sv \
    "$netlist" -f dv/ldpc/tb/tb.f >"$out/build_tb.log" 2>&1 || {
    tail -40 "$out/build_tb.log"
    echo "gls: netlist testbench build failed"
    exit 1
  }
  echo "gls: netlist testbench built in $((SECONDS - start)) s"
fi

# every top-level test of the reduced build in dv/ldpc/tests.list, with its case and seed
tests=$(awk -v lanes=$lanes '$4 == "dv/ldpc/run_top.sh" && $6 == lanes { print $7 ":" $8 ":" $9 }' dv/ldpc/tests.list)
[ -n "$tests" ] || { echo "gls: no LANES = $lanes top-level tests in dv/ldpc/tests.list"; exit 1; }
mkdir -p "$out/vectors"
passed=0
failed=0
for entry in $tests; do
  IFS=: read -r test case seed <<<"$entry"
  vectors=$out/vectors/$case-seed$seed.txt
  log=$out/$test-$case.log
  start=$SECONDS
  python3 dv/ldpc/model/gen_vectors.py --case "dv/ldpc/tests/cases/$case.txt" --out "$vectors" \
    --lanes $lanes --seed "$seed" >"$log" 2>&1 || {
    tail -5 "$log"
    echo "gls: $test on $case: vector generation failed"
    failed=$((failed + 1))
    continue
  }
  "$model" +TEST="$test" +SEED="$seed" +GRAPH="$graph" +VECTORS="$vectors" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" >>"$log" 2>&1 || true
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [[ $result =~ ^[0-9]+\ passed,\ 0\ failed$ ]] && grep -q 'Verilog \$finish' "$log"; then
    echo "gls: $test on $case passed in $((SECONDS - start)) s ($result)"
    passed=$((passed + 1))
  else
    grep -E 'ERROR|%Error|%Fatal' "$log" | head -10
    echo "gls: $test on $case FAILED in $((SECONDS - start)) s (${result:-no result line})"
    failed=$((failed + 1))
  fi
done
echo "gls: $passed netlist tests passed, $failed failed"

# outputs known after reset from an unknown start
start=$SECONDS
iverilog -g2012 -o "$out/reset_tb.vvp" -s sop_ldpc_gls_reset_tb \
  $all_cells $macros "$netlist" dv/ldpc/gls/sop_ldpc_gls_reset_tb.sv \
  >"$out/build_reset.log" 2>&1 || {
  tail -40 "$out/build_reset.log"
  echo "gls: reset testbench build failed"
  exit 1
}
vvp -n "$out/reset_tb.vvp" | tee "$out/reset_x.log"
echo "gls: reset netlist test in $((SECONDS - start)) s"
tail -n 1 "$out/reset_x.log" | grep -Eq '^[0-9]+ passed, 0 failed$' || {
  echo "gls: reset netlist test failed"
  exit 1
}
[ "$failed" -eq 0 ]
