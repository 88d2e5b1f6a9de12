#!/usr/bin/env bash
# usage: dv/formal/host_order/run.sh <build-dir> prove|cover
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${1:-build}" && cd "${1:-build}" && pwd)/formal_host_order
task=${2:-prove}
mkdir -p "$build"
cd "$here"
sby -f -d "$build/$task" host_order.sby "$task"
