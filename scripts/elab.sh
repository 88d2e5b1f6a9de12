#!/usr/bin/env bash
set -euo pipefail
build=${1:-build}
mkdir -p "$build/elab"
sed "s#build/elab#$build/elab#g" scripts/elab.ys > "$build/elab/elab.ys"
yosys -q -l "$build/elab/yosys.log" "$build/elab/elab.ys"
# read_slang turns a variable that is never assigned into an x constant, so slang reports those
slang --top sop_top -f rtl/sop_top.f -q -Wunassigned-variable -Werror=unassigned-variable -Wmultiple-always-assigns -Werror=multiple-always-assigns
echo "elab: no latch outside sop_clock_gate, no loop, no multiple or missing driver"
