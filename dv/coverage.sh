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
  rm -f "$2/uncovered.txt"
  verilator_coverage --write-info "$2/coverage.info" "${data[@]}"
  verilator_coverage --annotate "$2/annotated" "${data[@]}" > /dev/null

  # RTL only, less the exclusions; each exclusion is PATH or PATH:FIRST-LAST and a reason
  exclusions=$(dirname "$0")/coverage_exclude.txt
  if grep -v -E '^[[:space:]]*(#|$)' "$exclusions" | grep -q -v -E '^[^[:space:]]+[[:space:]]+[^[:space:]]'; then
    echo "an exclusion in $exclusions has no reason"
    exit 1
  fi
  # A module that no test elaborates has no points at all, so name every file without points
  lists=(rtl/tme_small.f rtl/tme_large.f $(sed -n 's|^-f ||p' rtl/tme_small.f rtl/tme_large.f))
  for file in $(grep -h -v -e '^//' -e '^-f ' "${lists[@]}" | grep -v '_pkg.sv$' | sort -u); do
    grep -q "^SF:$file\$" "$2/coverage.info" || echo "no coverage points in $file"
  done

  awk -F'[:,]' -v target="${COVERAGE_TARGET:-90}" -v uncovered="$2/uncovered.txt" '
    FNR == NR {
      if ($0 ~ /^[[:space:]]*(#|$)/) next
      split($0, words, /[[:space:]]+/)
      n = split(words[1], range, ":")
      excluded[++exclusions] = range[1]
      split(n > 1 ? range[2] : "0-0", bounds, "-")
      first[exclusions] = bounds[1]
      last[exclusions] = bounds[2]
      next
    }
    function skip(file, line, k) {
      for (k = 1; k <= exclusions; k++) {
        if (index(file, excluded[k]) != 1) continue
        if (last[k] == 0 || (line >= first[k] && line <= last[k])) return 1
      }
      return 0
    }
    function percent(hit, all) { return all ? 100 * hit / all : 100 }
    /^SF:/ { file = $2; rtl = file ~ /^rtl\// }
    rtl && /^DA:/ && !skip(file, $2) {
      lines[file]++
      if ($3 > 0) lines_hit[file]++; else print file ":" $2 " line" > uncovered
    }
    rtl && /^BRDA:/ && !skip(file, $2) {
      branches[file]++
      if ($5 != "-" && $5 > 0) branches_hit[file]++; else print file ":" $2 " " $4 > uncovered
    }
    END {
      printf "%-28s %17s %17s\n", "RTL file", "lines", "branches"
      for (file in lines) names[++count] = file
      for (i = 2; i <= count; i++) {
        for (j = i; j > 1 && names[j - 1] > names[j]; j--) {
          swap = names[j]; names[j] = names[j - 1]; names[j - 1] = swap
        }
      }
      for (i = 1; i <= count; i++) {
        file = names[i]
        printf "%-28s %5d/%5d %5.1f%% %5d/%5d %5.1f%%\n", substr(file, 5), lines_hit[file],
          lines[file], percent(lines_hit[file], lines[file]), branches_hit[file], branches[file],
          percent(branches_hit[file], branches[file])
        all_lines += lines[file]; all_lines_hit += lines_hit[file]
        all_branches += branches[file]; all_branches_hit += branches_hit[file]
      }
      if (all_lines == 0) {
        print "no RTL coverage points"
        exit 1
      }
      line_percent = percent(all_lines_hit, all_lines)
      branch_percent = percent(all_branches_hit, all_branches)
      printf "%-28s %5d/%5d %5.1f%% %5d/%5d %5.1f%%\n", "total", all_lines_hit, all_lines,
        line_percent, all_branches_hit, all_branches, branch_percent
      if (line_percent < target || branch_percent < target) {
        printf "below the %d%% target; uncovered points are listed in %s\n", target, uncovered
        exit 1
      }
      printf "meets the %d%% target\n", target
    }' "$exclusions" "$2/coverage.info"
  exit
fi

dir=$2 build=$4 top=$5 lists=$6 seed=$7
shift 8
args=(-f rtl/macros_sim.f -f "rtl/tme_$build.f" "+define+TME_BUILD_${build^^}")
IFS=, read -ra items <<< "$lists"
for item in ${items[@]}; do
  if [[ $item == *.f ]]; then args+=(-f "$item"); else args+=("$item"); fi
done

# Tests that share a build, top and lists share one model, built by the first of them
key=$(echo "$build $top $lists" | md5sum | cut -c1-12)
model=$(dirname "$dir")/models/$top-$key
mkdir -p "$model"
(
  flock 9
  if [[ ! -x $model/V$top ]]; then
    verilator --binary --coverage-line --coverage-user --assert --timing -Wno-fatal -Wno-lint \
      -Wno-style --x-assign unique --x-initial unique -j "${JOBS:-2}" --top-module "$top" \
      -Mdir "$model" "${args[@]}" > "$model/build.log" || { tail -20 "$model/build.log"; exit 1; }
  fi
) 9> "$model/lock"
"$model/V$top" "+verilator+seed+$seed" +verilator+rand+reset+2 \
  "+verilator+coverage+file+$dir/coverage.dat" "$@"
