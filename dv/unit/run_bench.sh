#!/usr/bin/env bash
# Build one unit testbench in Verilator and run it
# usage: run_bench.sh NAME TOP FILE_LIST [PLUSARGS...]
set -euo pipefail

name=$1
top=$2
list=$3
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$root/build/unit/$name
cd "$root"
mkdir -p "$build"

# Compile without optimization: the benches run for well under
# a second, so the compile is nearly all of their time
echo "$name: building $top"
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps -j "${JOBS:-2}" --top-module "$top" -Mdir "$build/obj" -o sim \
  -CFLAGS -O0 -f "$list" > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "$name: build failed"
  exit 1
fi

echo "$name: running"
"$build/obj/sim" "$@"
