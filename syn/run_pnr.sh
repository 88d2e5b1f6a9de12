#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-build}")/pnr
shift
units=("$@")
export SOP_ROOT=$root
export NUM_CORES=${NUM_CORES:-$(nproc)}
export TMPDIR=/tmp

status=0
for unit in "${units[@]}"; do
  work=$build/$unit
  mkdir -p "$work"
  echo "pnr: $unit in $work"
  WORK_HOME=$work make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" >"$work/flow.log" 2>&1 || {
    tail -n 20 "$work/flow.log"
    status=1
  }
done

python3 "$root/syn/pnr_report.py" "$build" "${units[@]}" || status=1
exit $status
