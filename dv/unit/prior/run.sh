#!/bin/bash
# Build and run the a priori unit bench with behavioural RAMs and with RAM
# macros, each from a random initial state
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

passed=0
failed=0
for ram in flops macros; do
  defines=()
  if [ "$ram" = macros ]; then
    defines=(-DKUR_RAM_MACROS dv/models/fakeregfile_128x64.sv)
  fi

  # Compile without optimization: the run takes a few seconds
  echo "a priori bench: building with $ram"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/1ps "${defines[@]}" -f dv/unit/prior/prior_tb.f \
    --top-module kur_prior_tb -Mdir "$build/$ram" -o sim -j "${JOBS:-2}" -CFLAGS -O0 \
    > "$build/$ram.build.log" 2>&1; then
    tail -n 20 "$build/$ram.build.log"
    echo "a priori bench: build with $ram failed"
    failed=$((failed + 1))
    continue
  fi

  echo "a priori bench: running with $ram"
  "$build/$ram/sim" +stim="$build/stim.txt" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" 2>&1 | tee "$build/$ram.log"
  status=${PIPESTATUS[0]}
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/$ram.log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "a priori bench: the run with $ram gave no summary"
    failed=$((failed + 1))
    continue
  fi
  read -r run_passed _ run_failed _ <<< "$summary"
  passed=$((passed + run_passed))
  failed=$((failed + run_failed))
  if [ "$status" -ne 0 ] && [ "$run_failed" -eq 0 ]; then
    echo "a priori bench: the run with $ram ended with status $status"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
