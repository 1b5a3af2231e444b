#!/usr/bin/env bash
# Linear datapath unit benches: uplink MAC array with solver, downlink solver
# with MAC array, and context store
# usage: run_linear.sh [BENCH...], every bench when none is named
# CASES may name case folders written beforehand, run one after another by
# each bench; without it linear_ref.py writes the unit cases.
set -uo pipefail

benches=("$@")
if [ ${#benches[@]} -eq 0 ]; then
  benches=(tb_linear tb_downlink tb_context)
fi

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build/linear}
cd "$root"
mkdir -p "$build"

read -r -a case_dirs <<< "${CASES:-}"
if [ ${#case_dirs[@]} -eq 0 ]; then
  echo "linear: writing cases"
  python3 dv/unit/linear/linear_ref.py --out "$build/cases" || exit 1
  case_dirs=("$build/cases")
fi

total_passed=0
total_failed=0

# Compile without optimization: each bench runs for a few
# seconds at most, against a minute or more of optimized compile
for bench in "${benches[@]}"; do
  echo "linear: building $bench"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "${JOBS:-2}" \
    -CFLAGS -O0 \
    --top-module "$bench" -Mdir "$build/obj_$bench" -f "dv/unit/linear/$bench.f" \
    > "$build/$bench.build.log" 2>&1; then
    echo "linear: $bench does not build, see $build/$bench.build.log"
    total_failed=$((total_failed + 1))
    continue
  fi
  for dir in "${case_dirs[@]}"; do
    log=$build/$bench.log
    if [ ${#case_dirs[@]} -gt 1 ]; then
      log=$build/$bench.$(basename "$dir").log
    fi
    echo "linear: running $bench on $dir"
    "$build/obj_$bench/V$bench" +cases="$dir" | tee "$log"
    summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
    if [ -z "$summary" ]; then
      echo "linear: $bench ended without a summary on $dir"
      total_failed=$((total_failed + 1))
      continue
    fi
    total_passed=$((total_passed + $(echo "$summary" | cut -d' ' -f1)))
    total_failed=$((total_failed + $(echo "$summary" | cut -d' ' -f3)))
  done
done

echo "linear: $total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
