#!/usr/bin/env bash
# Run one top-level case in the four-state simulator
# usage: tools/sim4.sh CASE_DIR SEED [random]
# With "random", every register of the design starts from a random two-state
# value instead of X.
set -euo pipefail
case_dir=$1
seed=$2
start=${3:-x}
options=()
if [[ $start == random ]]; then
  options+=(--two-state=random:"$seed" --two-state-module kur_top)
fi
echo "sim4: $(basename "$case_dir"), seed $seed, start $start"
exec poppy sim --timescale 1ns/1ps -f rtl/kur_top.f -f dv/tb/tb.f --top kur_tb \
  --seed "$seed" "${options[@]}" +case="$case_dir"
