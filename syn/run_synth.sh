#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-build}")/syn
mkdir -p "$build"
export SOP_ROOT=$root
export WORK_HOME=$build
export NUM_CORES=${NUM_CORES:-$(nproc)}
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" synth 2>&1 | tee "$build/synth.log" | tail -n 5
netlist=$(ls "$build"/results/asap7/soursop/base/1_synth.v 2>/dev/null || ls "$build"/results/asap7/soursop/base/1_2_yosys.v)
openroad -no_init -exit -threads "$NUM_CORES" <(cat <<TCL
foreach lib [glob $FLOW_HOME/platforms/asap7/lib/NLDM/*SS*.lib] { read_liberty \$lib }
foreach lib {fakeregfile_64x64 fakeram7_256x32 fakeram_512x8} { read_liberty $FLOW_HOME/platforms/asap7/lib/NLDM/\$lib.lib }
read_verilog $netlist
link_design sop_top
read_sdc $root/syn/constraint.sdc
report_checks -path_delay max -group_path_count 5 -format end
report_worst_slack -max
report_worst_slack -min
TCL
) | tee "$build/sta.log"
python3 "$root/syn/report.py" "$build"
