#!/usr/bin/env bash
# usage: dv/formal/scu_progress/run.sh <build-dir> n32|n64
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${1:-build}" && cd "${1:-build}" && pwd)/formal_scu_progress
task=${2:-n32}
mkdir -p "$build"
cd "$here"
sby -f -d "$build/$task" scu_progress.sby "$task"
