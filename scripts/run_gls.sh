#!/usr/bin/env bash
# usage: scripts/run_gls.sh [build-dir]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-build}")
out=$build/gls
netlist=$build/syn/results/asap7/soursop/base/1_2_yosys.v
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
vectors=$root/dv/tests/cases/noiseless_short.txt
cd "$root"

for tool in verilator iverilog vvp; do
  command -v "$tool" >/dev/null || { echo "gls: $tool not found"; exit 1; }
done
if [ ! -f "$netlist" ]; then
  bash syn/run_synth.sh "$build"
fi

# the library's flops race in Verilator, so its sequential file is replaced there
packages=$(grep '_pkg\.sv$' rtl/sop_top.f)
logic_cells=$(ls "$cells"/*RVT*.v | grep -v _SEQ_)
all_cells=$(ls "$cells"/*RVT*.v "$cells/empty.v")
macros="dv/gls/fakeregfile_64x64.sv dv/gls/fakeram7_256x32.sv dv/gls/fakeram_512x8.sv"
mkdir -p "$out"

# noiseless candidates through the top-level testbench
start=$SECONDS
verilator --binary --timing --assert \
  --x-assign unique --x-initial unique --timescale 1ns/100fs \
  --top-module sop_tb_top -j 2 -Wno-SPECIFYIGN \
  --Mdir "$out/obj_tb" \
  $packages $logic_cells "$cells/empty.v" $macros \
  dv/gls/DFFHQx4_ASAP7_75t_R.sv dv/gls/ICGx1_ASAP7_75t_R.sv \
  "$netlist" -f dv/tb/tb.f >"$out/build_tb.log" 2>&1 || {
  tail -40 "$out/build_tb.log"
  echo "gls: netlist testbench build failed"
  exit 1
}
"$out/obj_tb/Vsop_tb_top" +TEST=noiseless +SEED=1 +VECTORS="$vectors" \
  +verilator+rand+reset+2 +verilator+seed+1 | tee "$out/noiseless.log"
echo "gls: noiseless netlist test in $((SECONDS - start)) s"

# outputs known after reset from an unknown start
start=$SECONDS
iverilog -g2012 -o "$out/reset_tb.vvp" -s sop_gls_reset_tb \
  rtl/sop_pkg.sv $all_cells $macros "$netlist" dv/gls/sop_gls_reset_tb.sv \
  >"$out/build_reset.log" 2>&1 || {
  tail -40 "$out/build_reset.log"
  echo "gls: reset testbench build failed"
  exit 1
}
vvp -n "$out/reset_tb.vvp" | tee "$out/reset.log"
echo "gls: reset netlist test in $((SECONDS - start)) s"
tail -n 1 "$out/reset.log" | grep -Eq '^[0-9]+ passed, 0 failed$' || {
  echo "gls: reset netlist test failed"
  exit 1
}
