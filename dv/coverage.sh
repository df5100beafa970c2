#!/usr/bin/env bash
# Coverage in Verilator: 'tests' gives the test list of the coverage run, 'run' takes the
# arguments of a test hook, 'report' checks a folder's lines, branches and cover points per build
set -euo pipefail

# The coverage run leaves out these tests of dv/tests.list. The accuracy runs are listed known
# issues, which stop at their first error and so write no coverage data. On a full run of the
# small build, every RTL line and branch point hit by one of the others was also hit by another
# test.
dropped=(
  top_measure_accuracy
  top_measure_accuracy_large
  top_measure_throughput
  top_refine_accuracy_sad
  formal_fork_small
  top_refine_accuracy
  top_refine_accuracy_large
  top_refine_accuracy_sad_large
  top_refine_accuracy_2
  top_refine_accuracy_large_2
  top_refine_accuracy_sad_2
  top_refine_accuracy_sad_large_2
)

# The refinement accuracy runs measure a target on pictures drawn from the simulator's random
# numbers, and Verilator draws other pictures from the same seed, on which the SATD line of the
# small build found 94.5% instead of 98.4%. They are the longest runs of the list, and the other
# refinement tests reach the same RTL.

# The top-level runs of the formal checkers are left out as well. Each binds its checker into the
# top level, which makes a model of its own to build, and the checkers hold no RTL lines.

# The list of the coverage run starts with one test of each model, the top level first, so
# that the models build side by side, and then takes the long tests ahead of the short ones
if [[ $1 == tests ]]; then
  grep -v -E '^[[:space:]]*(#|$)' "${TEST_LIST:-dv/tests.list}" |
    grep -v -E "^($(IFS='|'; echo "${dropped[*]}"))[[:space:]]" |
    awk '!($1 ~ /^formal_/ && $3 == "tb")' |
    awk '{
      rank = $3 == "tb" ? ($2 == "large" ? 0 : 1) : 2
      if (!seen[$2 " " $3 " " $4]++) print 0, rank, NR, $0
      else print 1, / \+long/ ? 0 : rank + 1, NR, $0
    }' | sort -k1,1n -k2,2n -k3,3n | cut -d' ' -f4-
  exit
fi

if [[ $1 == report ]]; then
  out=$2
  status=0
  exclusions=$(dirname "$0")/coverage_exclude.txt
  if grep -v -E '^[[:space:]]*(#|$)' "$exclusions" | grep -q -v -E '^[^[:space:]]+[[:space:]]+[^[:space:]]'; then
    echo "an exclusion in $exclusions has no reason"
    exit 1
  fi
  rm -f "$out"/uncovered_*.txt
  missing=()

  for build in small large; do
    data=()
    for name in $(awk -v build=$build '$2 == build {print $1}' "$out/selected"); do
      [[ -f $out/$name/coverage.dat ]] && data+=("$out/$name/coverage.dat")
    done
    echo
    if ((${#data[@]} == 0)); then
      echo "$build build: no coverage data in $out"
      status=1
      continue
    fi
    verilator_coverage --write-info "$out/$build.info" "${data[@]}"
    verilator_coverage --annotate "$out/annotated_$build" "${data[@]}" > /dev/null

    # Files without points in this build, checked once both builds are in
    lists=(rtl/tme_$build.f $(sed -n 's|^-f ||p' rtl/tme_$build.f))
    for file in $(grep -h -v -e '^//' -e '^-f ' "${lists[@]}" | grep -v '_pkg.sv$' | sort -u); do
      grep -q "^SF:$file\$" "$out/$build.info" || missing+=("$file")
    done

    # RTL lines and branch points, less the exclusions; each is PATH or PATH:FIRST-LAST
    awk -F'[:,]' -v target="${COVERAGE_TARGET:-90}" -v build=$build \
      -v uncovered="$out/uncovered_$build.txt" '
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
        printf "%-28s %17s %17s\n", build " build, RTL file", "lines", "branches"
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
          print build " build: no RTL coverage points"
          exit 1
        }
        line_percent = percent(all_lines_hit, all_lines)
        branch_percent = percent(all_branches_hit, all_branches)
        printf "%-28s %5d/%5d %5.1f%% %5d/%5d %5.1f%%\n", "total", all_lines_hit, all_lines,
          line_percent, all_branches_hit, all_branches, branch_percent
        if (line_percent < target || branch_percent < target) {
          printf "%s build: below the %d%% target; uncovered points are listed in %s\n", build,
            target, uncovered
          exit 1
        }
        printf "%s build: lines and branches meet the %d%% target\n", build, target
      }' "$exclusions" "$out/$build.info" || status=1

    # Cover points of the testbench, summed over the build's tests; every one must be hit
    awk -F"'" -v build=$build '
      $2 ~ /\001t\002covergroup/ {
        n = split($2, fields, "\001")
        for (i = 1; i <= n; i++) if (fields[i] ~ /^h\002/) name = substr(fields[i], 3)
        hits[name] += $3
      }
      END {
        for (name in hits) {
          points++
          if (hits[name] == 0) {
            printf "%s build: cover point %s not hit\n", build, name
            missed++
          }
        }
        if (points == 0) {
          print build " build: no cover points"
          exit 1
        }
        printf "%s build: %d of %d cover points hit\n", build, points - missed, points
        exit (missed > 0)
      }' "${data[@]}" || status=1
  done

  # A module that no test elaborates has no points at all. A file may lack points in one build
  # only, as tme_bi does in the small one, and a file of continuous assignments alone has none,
  # which its exclusion states.
  for file in $(printf '%s\n' "${missing[@]}" | sort -u); do
    grep -q "^SF:$file\$" "$out/small.info" "$out/large.info" 2> /dev/null && continue
    if ! grep -v -E '^[[:space:]]*(#|$)' "$exclusions" | awk '{print $1}' | grep -q -x -F "$file"; then
      echo "no coverage points in $file in either build"
      status=1
    fi
  done
  exit $status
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
