#!/usr/bin/env bash
# Compiles and runs one test in the simulator: DIR NAME BUILD TOP LISTS SEED STATE [PLUSARGS]
set -euo pipefail
build=$3 top=$4 lists=$5 seed=$6 state=$7
shift 7

args=(-f rtl/macros_sim.f -f "rtl/tme_$build.f" "+define+TME_BUILD_${build^^}")
IFS=, read -ra items <<< "$lists"
for item in ${items[@]}; do
  if [[ $item == *.f ]]; then args+=(-f "$item"); else args+=("$item"); fi
done
if [[ $state != - ]]; then
  args+=("--two-state=random:$seed" --two-state-module "$state")
fi

exec poppy sim "${args[@]}" --top "$top" --seed "$seed" "$@"
