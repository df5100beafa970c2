#!/usr/bin/env bash
# Runs one test on the synthesized netlist of its build in the simulator, from unknown register
# values: NETLIST_ROOT DIR NAME BUILD TOP LISTS SEED STATE [PLUSARGS]
set -euo pipefail
root=$1 build=$4 top=$5 lists=$6 seed=$7
shift 8

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
args=(rtl/tme_pkg.sv -f rtl/macros_sim.f "$cells"/*_RVT_*.v "$cells/empty.v" "$root/$build/netlist.v"
  "+define+TME_BUILD_${build^^}" -nospecify)
IFS=, read -ra items <<< "$lists"
for item in "${items[@]}"; do
  if [[ $item == *.f ]]; then args+=(-f "$item"); else args+=("$item"); fi
done

exec poppy sim "${args[@]}" --top "$top" --seed "$seed" "$@"
