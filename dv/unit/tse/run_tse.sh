#!/bin/sh
# Engine unit test: cases from the Python reference, then the testbench
set -e
cd "$(dirname "$0")/../../.."
out=${1:-build/tse}
seed=${2:-1}
vectors=${3:-6}
exhaustive=${4:-5000}
mkdir -p "$out"
echo "generating cases, seed $seed, $vectors vectors a case"
python3 dv/unit/tse/gen_cases.py --out "$out/cases" --seed "$seed" --vectors "$vectors" \
  --exhaustive-limit "$exhaustive"
# Compile without optimization: the slower run costs less
# than the optimized compile
echo "building the testbench"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
  -j "${JOBS:-2}" -CFLAGS -O0 \
  --top-module tb_kur_tse -Mdir "$out/obj" -f dv/unit/tse/tse.f dv/unit/tse/tb_kur_tse.sv \
  > "$out/build.log" 2>&1
echo "running, random initial state"
"$out/obj/Vtb_kur_tse" +cases="$out/cases" +seed="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" | tee "$out/sim.log"
grep -q "^[0-9]* passed, 0 failed" "$out/sim.log"
