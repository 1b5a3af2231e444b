#!/bin/bash
# A priori unit bench, behavioural RAMs and RAM macros
# Usage: dv/unit/prior/run.sh [BUILD_DIR] [SEED]
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/unit/prior}
seed=${2:-1}
mkdir -p "$build"
cd "$root"

echo "a priori bench: writing stimulus and expected outcomes, seed $seed"
if ! python3 dv/unit/prior/prior_cases.py --seed "$seed" --out "$build/stim.txt" > "$build/cases.log"; then
  tail -n 5 "$build/cases.log"
  echo "0 passed, 1 failed"
  exit 1
fi
tail -n 1 "$build/cases.log"

# Run each build from a random initial state
dv/unit/run_bench.sh --rams --build "$build" prior kur_prior_tb dv/unit/prior/prior_tb.f \
  +stim="$build/stim.txt" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
