#!/bin/sh
# Build and run the Gram and Cholesky testbench: run.sh SEED COUNT EXACT
set -e
seed=${1:-1}
count=${2:-200}
exact=${3:-1}
build=build/gram_chol/seed${seed}_exact${exact}
mkdir -p $build
echo "writing cases, seed $seed"
python3 dv/unit/gram_chol/gram_chol_ref.py --seed "$seed" --count "$count" --out $build/cases_$seed.txt
# Compile without optimization: the slower run costs less
# than the optimized compile
echo "building testbench"
verilator --binary --timing --assert --top-module tb_gram_chol -f dv/unit/gram_chol/tb.f \
  -j "${JOBS:-2}" -CFLAGS -O0 \
  -Mdir $build/obj -o tb_gram_chol > $build/build.log 2>&1 || { tail -n 20 $build/build.log; exit 1; }
$build/obj/tb_gram_chol +cases=$build/cases_$seed.txt +seed="$seed" +exact="$exact"
