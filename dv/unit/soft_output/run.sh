#!/bin/bash
# Soft-output unit bench, behavioural RAMs and RAM macros
# Usage: dv/unit/soft_output/run.sh [BUILD_DIR] [SEED]
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/unit/soft_output}
seed=${2:-1}
mkdir -p "$build"
cd "$root"

echo "soft-output bench: writing stimulus, seed $seed"
if ! python3 dv/unit/soft_output/softout_cases.py --seed "$seed" --out "$build/stim.txt"; then
  echo "0 passed, 1 failed"
  exit 1
fi

# Run each build from a random initial state
dv/unit/run_bench.sh --rams --build "$build" soft_output kur_soft_output_tb \
  dv/unit/soft_output/soft_output_tb.f +stim="$build/stim.txt" +verilator+rand+reset+2 +verilator+seed+"$seed"
