#!/usr/bin/env bash
# Line and branch coverage in Verilator: 'run' takes the arguments of a test hook, 'report' sums a folder
set -euo pipefail

if [[ $1 == report ]]; then
  shopt -s nullglob
  data=("$2"/*/coverage.dat)
  if ((${#data[@]} == 0)); then
    echo "no coverage data in $2"
    exit 1
  fi
  verilator_coverage --write-info "$2/coverage.info" "${data[@]}"
  verilator_coverage --annotate "$2/annotated" "${data[@]}" > /dev/null
  # RTL only: the testbench and the macro models do not count
  awk -F'[:,]' '
    /^SF:/ { rtl = $2 ~ /(^|\/)rtl\// && $2 !~ /\/macros\// }
    rtl && /^DA:/ { lines++; if ($3 > 0) lines_hit++ }
    rtl && /^BRDA:/ { branches++; if ($5 != "-" && $5 > 0) branches_hit++ }
    END {
      printf "RTL lines %d of %d (%.1f%%), branches %d of %d (%.1f%%)\n", lines_hit, lines,
        lines ? 100 * lines_hit / lines : 0, branches_hit, branches,
        branches ? 100 * branches_hit / branches : 0
    }' "$2/coverage.info"
  exit 0
fi

dir=$2 build=$4 top=$5 lists=$6 seed=$7
shift 8
args=(-f rtl/macros_sim.f -f "rtl/tme_$build.f" "+define+TME_BUILD_${build^^}")
IFS=, read -ra items <<< "$lists"
for item in ${items[@]}; do
  if [[ $item == *.f ]]; then args+=(-f "$item"); else args+=("$item"); fi
done

verilator --binary --coverage-line --coverage-user --assert --timing -Wno-fatal -Wno-lint \
  -Wno-style --x-assign unique --x-initial unique -j "${JOBS:-2}" --top-module "$top" \
  -Mdir "$dir/obj" "${args[@]}" > "$dir/build.log"
"$dir/obj/V$top" "+verilator+seed+$seed" +verilator+rand+reset+2 \
  "+verilator+coverage+file+$dir/coverage.dat" "$@"
