#!/usr/bin/env bash
# usage: dv/formal/select_net/run.sh <build-dir>
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${1:-build}" && cd "${1:-build}" && pwd)/formal_select_net
mkdir -p "$build"
cd "$here"
sby -f -d "$build/run" select_net.sby
