#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-build}")/syn
block=${2:-polar}
mkdir -p "$build"
export SOP_ROOT=$root
export SOP_BLOCK=$block
export WORK_HOME=$build
export NUM_CORES=${NUM_CORES:-$(nproc)}
export TMPDIR=/tmp
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk")

"${flow[@]}" synth >"$build/synth.log" 2>&1 || {
  tail -n 20 "$build/synth.log"
  exit 1
}

SOP_LIBS=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
export SOP_LIBS
if [[ $block == ldpc ]]; then
  export SOP_NETLIST=$build/results/asap7/soursop_ldpc/base/1_2_yosys.v SOP_TOP=sop_ldpc_top
else
  export SOP_NETLIST=$build/results/asap7/soursop/base/1_2_yosys.v SOP_TOP=sop_top
fi
export SOP_SDC=$root/syn/constraint.sdc
sta -no_init -exit "$root/syn/sta.tcl" >"$build/sta.log" 2>&1

python3 "$root/syn/report.py" "$build" "$block"
