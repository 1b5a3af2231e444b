#!/bin/bash
# Build and run the soft-output bench with behavioural RAMs and with RAM
# macros, each from a random initial state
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

passed=0
failed=0
for ram in flops macros; do
  defines=()
  if [ "$ram" = macros ]; then
    defines=(-DKUR_RAM_MACROS dv/models/fakeregfile_128x64.sv)
  fi

  # Compile without optimization: the run takes a second or two
  echo "soft-output bench: building with $ram"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/1ps "${defines[@]}" -f dv/unit/soft_output/soft_output_tb.f \
    --top-module kur_soft_output_tb -Mdir "$build/$ram" -o sim -j "${JOBS:-2}" -CFLAGS -O0 \
    > "$build/$ram.build.log" 2>&1; then
    tail -n 20 "$build/$ram.build.log"
    echo "soft-output bench: build with $ram failed"
    failed=$((failed + 1))
    continue
  fi

  echo "soft-output bench: running with $ram"
  "$build/$ram/sim" +stim="$build/stim.txt" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    2>&1 | tee "$build/$ram.log"
  status=${PIPESTATUS[0]}
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/$ram.log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "soft-output bench: the run with $ram gave no summary"
    failed=$((failed + 1))
    continue
  fi
  read -r run_passed _ run_failed _ <<< "$summary"
  passed=$((passed + run_passed))
  failed=$((failed + run_failed))
  if [ "$status" -ne 0 ] && [ "$run_failed" -eq 0 ]; then
    echo "soft-output bench: the run with $ram ended with status $status"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
