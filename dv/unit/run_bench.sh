#!/usr/bin/env bash
# Build one unit testbench in Verilator and run it
# usage: run_bench.sh [--rams] [--build DIR] NAME TOP FILE_LIST [PLUSARGS...]
set -uo pipefail

builds=(obj)
build=
while [[ $# -gt 0 && $1 == --* ]]; do
  case $1 in
    --rams) builds=(flops macros) ;;
    --build)
      build=$2
      shift
      ;;
    *)
      echo "run_bench.sh: unknown option $1"
      exit 2
      ;;
  esac
  shift
done
name=$1
top=$2
list=$3
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${build:-$root/build/unit/$name}
cd "$root"
mkdir -p "$build"

# With --rams the bench is built and run twice, with behavioural RAMs in
# flops/ and with the RAM macros in macros/, and the two tallies are added
passed=0
failed=0
for ram in "${builds[@]}"; do
  defines=()
  label=$top
  if [ "$ram" = macros ]; then
    defines=(-DKUR_RAM_MACROS dv/models/fakeregfile_128x64.sv)
  fi
  if [ "$ram" != obj ]; then
    label="$top with $ram"
  fi

  # Compile without optimization: the benches run for a few seconds at
  # most, so the compile is nearly all of their time
  echo "$name: building $label"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/1ps "${defines[@]}" -j "${JOBS:-2}" --top-module "$top" -Mdir "$build/$ram" \
    -o sim -CFLAGS -O0 -f "$list" > "$build/$ram.build.log" 2>&1; then
    tail -n 30 "$build/$ram.build.log"
    echo "$name: build with $ram failed"
    failed=$((failed + 1))
    continue
  fi

  # Count the run's own tally, and a bad exit status that it does not show
  echo "$name: running $label"
  "$build/$ram/sim" "$@" 2>&1 | tee "$build/$ram.log"
  status=${PIPESTATUS[0]}
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/$ram.log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "$name: the run with $ram gave no summary"
    failed=$((failed + 1))
    continue
  fi
  read -r run_passed _ run_failed _ <<< "$summary"
  passed=$((passed + run_passed))
  failed=$((failed + run_failed))
  if [ "$status" -ne 0 ] && [ "$run_failed" -eq 0 ]; then
    echo "$name: the run with $ram ended with status $status"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
