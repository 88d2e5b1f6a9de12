#!/usr/bin/env bash
# read_slang turns an undriven variable into an x constant, so any x left after proc marks one
set -euo pipefail
build=${1:-build}
mkdir -p "$build/elab"
sed "s#build/elab#$build/elab#g" scripts/elab.ys > "$build/elab/elab.ys"
yosys -q -l "$build/elab/yosys.log" "$build/elab/elab.ys"
if grep -nE "connect .* [0-9]+'[01]*x" "$build/elab/sop_top.il"; then
  echo "elab: undriven bits found (x constants above)"
  exit 1
fi
echo "elab: no latch outside sop_clock_gate, no loop, no multiple or missing driver"
