#!/bin/bash
# Build and run the control path bench
# Usage: dv/unit/ctrl/run.sh [BUILD_DIR] [SEED]
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/unit/ctrl}
seed=${2:-20240611}
mkdir -p "$build"
cd "$root"

echo "control bench: writing the flag table from the model"
python3 dv/unit/ctrl/flag_cases.py --out "$build/flag_cases.txt" || {
  echo "0 passed, 1 failed"
  exit 1
}

echo "control bench: building"
# Build without C++ optimization: the bench runs in under a
# second, but an optimized build takes minutes
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps -Idv/unit/ctrl -f dv/unit/ctrl/kur_ctrl_tb.f --top-module kur_ctrl_tb \
  -Mdir "$build/obj" -o sim -j "${JOBS:-2}" -CFLAGS -O0 \
  > "$build/build.log" 2>&1 || {
  tail -n 20 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

echo "control bench: running, seed $seed"
"$build/obj/sim" +seed="$seed" +flags="$build/flag_cases.txt" +verilator+quiet | tee "$build/run.log"
tail -n 20 "$build/run.log" | grep -q '^[0-9]* passed, 0 failed$'
