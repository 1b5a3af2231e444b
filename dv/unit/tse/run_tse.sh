#!/bin/sh
# Engine unit test: cases from the Python reference, then the testbench
set -e
cd "$(dirname "$0")/../../.."
out=${1:-build/tse}
seed=${2:-1}
vectors=${3:-6}
exhaustive=${4:-5000}
set=${5:-plain}
rtl=${RTL_DIR:-rtl}
mkdir -p "$out"
echo "generating $set cases, seed $seed, $vectors vectors a case"
python3 dv/unit/tse/gen_cases.py --out "$out/cases" --seed "$seed" --vectors "$vectors" \
  --exhaustive-limit "$exhaustive" --set "$set"

# Take every source from the RTL folder, and any engine file that the list does not name yet
sed "s|^rtl/|$rtl/|" dv/unit/tse/tse.f > "$out/tse.f"
for file in "$rtl"/kur_tse*.sv; do
  grep -qx "$file" "$out/tse.f" || echo "$file" >> "$out/tse.f"
done
echo "building the testbench from $rtl"

# Compile without optimization: the slower run costs less
# than the optimized compile
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
  -j "${JOBS:-2}" -CFLAGS -O0 \
  --top-module tb_kur_tse -Mdir "$out/obj" -f "$out/tse.f" dv/unit/tse/tb_kur_tse.sv \
  > "$out/build.log" 2>&1 || { tail -20 "$out/build.log"; exit 1; }
echo "running, random initial state"
"$out/obj/Vtb_kur_tse" +cases="$out/cases" +seed="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" | tee "$out/sim.log"
grep -q "^[0-9]* passed, 0 failed" "$out/sim.log"
