#!/bin/sh
# Engine unit test: cases from the Python reference, then the testbench
set -e
cd "$(dirname "$0")/../../.."
out=${1:-build/tse}
seed=${2:-1}
mkdir -p "$out"
echo "generating cases, seed $seed"
python3 dv/unit/tse/gen_cases.py --out "$out/cases" --seed "$seed" --vectors 6 --exhaustive-limit 5000
echo "building the testbench"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_kur_tse \
  -Mdir "$out/obj" -f dv/unit/tse/tse.f dv/unit/tse/tb_kur_tse.sv > "$out/build.log" 2>&1
"$out/obj/Vtb_kur_tse" +cases="$out/cases" +seed="$seed" | tee "$out/sim.log"
grep -q "^[0-9]* passed, 0 failed" "$out/sim.log"
