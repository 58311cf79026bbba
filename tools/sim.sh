#!/usr/bin/env bash
# usage: tools/sim.sh FILELIST TOP SEED [WORDS...]
# SIM_DUT names a module to start from a random two-state value, SIM_CACHE a folder for compiled work.
set -euo pipefail

file_list=$1
top=$2
seed=$3
shift 3

options=(-f "$file_list" --top "$top" --seed "$seed" --build-threads 2)
if [[ -n "${SIM_DUT:-}" ]]; then
  options+=("--two-state=random:$seed" --two-state-module "$SIM_DUT")
fi
if [[ -n "${SIM_CACHE:-}" ]]; then
  mkdir -p "$SIM_CACHE"
  options+=(--cache "$SIM_CACHE")
fi

exec poppy sim "${options[@]}" "$@"
