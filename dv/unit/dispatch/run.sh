#!/bin/bash
# Build and run the dispatch and soft-output bench
# Usage: dv/unit/dispatch/run.sh [BUILD_DIR] [SEED]
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/dispatch/unit}
seed=${2:-1}
mkdir -p "$build"
cd "$root"

echo "dispatch bench: writing stimulus, seed $seed"
python3 dv/unit/dispatch/dispatch_model.py --seed "$seed" --out "$build/stim.txt"

# Compile without optimization: the run takes a few seconds,
# the optimized build over a minute
echo "dispatch bench: building"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -f dv/unit/dispatch/dispatch_tb.f --top-module kur_dispatch_tb \
  -Mdir "$build/obj" -o sim -j "${JOBS:-2}" -CFLAGS -O0 \
  > "$build/build.log" 2>&1 || {
  tail -n 20 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

echo "dispatch bench: running"
"$build/obj/sim" +stim="$build/stim.txt" +seed="$seed"
