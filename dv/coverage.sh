#!/usr/bin/env bash
# Coverage in Verilator: 'tests' gives the test list of the coverage run, 'build' builds its models,
# 'run' takes the arguments of a test hook, 'report' checks a folder's lines, branches and cover
# points per build
set -euo pipefail

# The coverage run leaves out these tests of dv/tests.list, which make test still runs. Unless
# said otherwise, every RTL line, branch point and cover point that a test hit on a run of the
# full list was also hit by a test that stays. dv/coverage_redundant.py finds such tests and
# whole models from a finished run, and gives the figures of the list without them.
# The top-level runs of the formal checkers are left out below as well, because each binds its
# checker into the top level, which makes a model of its own, and the checkers hold no RTL lines.

# The accuracy runs are listed known issues, which stop at their first error and so write no
# coverage data
dropped=(top_measure_accuracy top_measure_accuracy_large)

# The CTU period runs at the smallest budget are listed known issues too
dropped+=(top_drain_period top_drain_period_large)

# The refinement accuracy runs measure a target on pictures drawn from the simulator's random
# numbers, and Verilator draws other pictures from the same seed, on which the SATD line of the
# small build found 94.5% instead of 98.4%. They are the longest runs of the list, and the other
# refinement tests reach the same RTL. The pooled runs name their content seeds, so Verilator
# would see the same four pictures, but each runs the job of the others four times over.
dropped+=(top_refine_accuracy top_refine_accuracy_large top_refine_accuracy_sad
  top_refine_accuracy_sad_large top_refine_accuracy_2 top_refine_accuracy_large_2
  top_refine_accuracy_sad_2 top_refine_accuracy_sad_large_2 top_refine_accuracy_pooled
  top_refine_accuracy_pooled_large top_refine_accuracy_sad_pooled
  top_refine_accuracy_sad_pooled_large)

# formal_regs_small binds the queue and push checkers into the register unit's testbench, which
# also makes a model of its own, whose build took 161 s of CPU time. regs_small and regs_small_2
# hit every RTL point that it hit.
dropped+=(formal_regs_small)

# Small build: the tests of the window and rings, the refinement unit and the SAD tree, the formal
# wrappers' testbench and the two throughput runs, of which top_refine_throughput is the build's
# longest.
dropped+=(winhv_small_state fme_abort_small fme_small fme_small_2 fme_small_stall fme_bi_small
  sad_directed_small sad_random_small sad_random_small_2 formal_units formal_units_state
  top_measure_throughput top_refine_throughput)

# Large build: the unit tests of tme_bi, the window and rings, the SAD tree and the sequencer, and
# the output unit's tests without its checkers, which formal_out_large and formal_out_abort_large
# run with them. Those five models took 1,160 s of CPU time to build, tme_bi's 641 s of it. The
# throughput and read latency runs are the longest four of the list, at 1,482 s in Verilator.
dropped+=(bi_abort_large bi_abort_large_2 bi_large bi_large_2 winhv_large winhv_large_state
  sad_directed_large sad_random_large sad_random_large_2 out_abort_large out_large out_reset_large
  seq_large seq_large_2 top_measure_latency_large top_measure_latency_bi_large
  top_measure_throughput_large top_refine_throughput_large)

# The reference-read run over 144 CTUs differs from the one above only in its picture width
dropped+=(top_reference_reads_wide_large)

# The tiled throughput run on the large build is as long as the runs above. Of the top-level
# tile tests the large build keeps the two that hit its tile cover points, and the small build
# leaves out its two longest, for their run time. The other tile rules are counted from the unit
# tile tests of both builds and the other top-level tile tests of the small build.
dropped+=(tile2_measure_refine_large top_tile_predictors_large top_tile_rows68_large
  top_tile_wide_large top_tile_reject_large top_tile_errors_large top_tile_ring_wait_large
  top_tile_wide top_tile_ring_wait)

# Unit models that the top-level tests and the other unit models cover: the window and ring
# testbenches and the window read testbenches of the three configurations, the H/V unit in the
# tile build, the large build's output unit without its checkers and its sequencer. Their builds
# took 1,535 s of CPU time and their tests 204 s.
dropped+=(hv_tile_build out_tile_large seq_tile_large winread_large winread_large_state
  winread_small winread_small_state winread_tile_large winread_tile_small winread_tile_build
  winhv_small winhv_tile_large winhv_tile_small winhv_tile_build)

# Unit tests whose points the other tests of their own model also hit, in the same instances
dropped+=(fme_large fme_large_2 fme_large_stall hv_large_state hv_small_state hv_tile_large
  hv_tile_small mvp_large mvp_small mvp_tile_large mvp_tile_small out_reset_small out_small
  out_tile_small rd_limit_large rd_limit_small rd_mixed_large rd_mixed_small rd_reset_large
  rd_reset_small rd_split_large rd_split_small rd_stream_large rd_stream_small rd_tile_large
  rd_tile_small regs_large regs_small_2 seq_small seq_small_2 tile2_unit formal_out_large
  fme_bi_large)

# Top-level tests that add nothing to the ones that stay. Those of the large build took 3,620 s
# of CPU time, most of the run's test time.
dropped+=(top_abort_then_reset top_abort_then_reset_large top_apb_first_cycle
  top_apb_first_cycle_large top_axi_4k_rows top_axi_4k_rows_large top_basic_sizes
  top_basic_sizes_large top_bi_abort_large top_bi_backpressure_large top_bi_random_large_2
  top_bi_read_error_large top_budget_overrun top_budget_overrun_large top_field_guard_2160
  top_field_guard_2160_large top_field_guard_720 top_field_guard_720_large
  top_measure_reference_reads top_measure_reference_reads_large top_narrow_backpressure
  top_narrow_backpressure_large top_random_jobs top_random_jobs_2 top_random_jobs_2_large
  top_random_jobs_large top_random_wide top_random_wide_large top_random_wide_large_2
  top_read_error_late top_read_error_source top_read_error_window top_read_error_window_large
  top_refine_abort top_refine_abort_large top_refine_basic_sizes top_refine_basic_sizes_large
  top_refine_random_jobs top_refine_random_jobs_large top_refine_read_error_window
  top_refine_read_error_window_large top_refine_slow_memory_edge top_refine_slow_memory_edge_large
  top_slow_memory_edge top_slow_memory_edge_large top_stream_backpressure
  top_stream_backpressure_large top_table_write_busy top_table_write_busy_large
  top_temporal_two_frames top_temporal_two_frames_large top_testsrc_content
  top_testsrc_content_large top_two_refs_large top_width_not_multiple top_width_not_multiple_large
  top_write_error top_write_error_large top_cover_read_errors top_cover_read_errors_large
  top_cover_metric_sad top_cover_metric_sad_large top_tile_edges top_tile_edges_large
  top_tile_one_column top_tile_predictors top_tile_rows68 top_tile_errors)

# Coverage is counted in the small and large builds. The tile build differs from the large build
# in its ring sizes alone, and the unit tile tests run the window and H/V units with its rings.
# The lines of tme_tile2 are counted in the small build from its unit testbench, which places the
# block over two stub engines. A model of the full-size testbench that counted tme_tile2.sv alone
# took 199 s of CPU time to verilate and wrote 437 MB of C++, more than twice the large build's
# model, and the stub model builds in under a minute.
#
# The runner keeps the order of this list, so that no test waits for its model while another
# model is ready. The small build's top-level tests come first, because their model is built long
# before the large one, then those of the large build, and the unit tests last, whose models are
# built after both. Within each group the runs from unknown values go first, as in make test.
if [[ $1 == tests ]]; then
  shift
  names=$(IFS='|'; echo "${*:-[^[:space:]]+}")
  grep -v -E '^[[:space:]]*(#|$)' "${TEST_LIST:-dv/tests.list}" |
    grep -E "^[[:space:]]*($names)[[:space:]]" |
    grep -v -E "^($(IFS='|'; echo "${dropped[*]}"))[[:space:]]" |
    awk '$2 == "small" || $2 == "large"' |
    awk '!($1 ~ /^formal_/ && $3 == "tb") {
      print ($3 != "tb" ? 2 : $2 == "small" ? 0 : 1), ($6 == "-" ? 0 : 1), NR, $0}' |
    sort -k1,1n -k2,2n -k3,3n |
    cut -d' ' -f4-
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

  # Model builds, which ran beside the tests
  built=$(find "$out/models" -mindepth 2 -maxdepth 2 -name 'V*' -type f -perm -u+x | wc -l)
  all=$(find "$out/models" -mindepth 1 -maxdepth 1 -type d | wc -l)
  cat "$out"/models/*/time 2> /dev/null | awk -v built="$built" -v all="$all" '
    {wall = $1 > wall ? $1 : wall; cpu += $2 + $3}
    END {printf "%d of %d models built, the longest in %.0f s, in %.0f s of CPU time\n", built, all,
      wall, cpu}'
  ((built == all)) || status=1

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

# Folder of the model that a test's build, top and lists select
model_dir() {
  echo "$1/models/$3-$(echo "$2 $3 $4" | md5sum | cut -c1-12)"
}

# Verilates one model into its folder and compiles it; the make call joins the job slots of the
# make call of 'build'. The compiler spends most of a build on a few functions of 50,000 lines and
# more, so we split them at 2,000 statements and compile the hot code at -O1 instead of -Os. On
# the refinement unit's model that took 35% less CPU time to build, ran its long test as fast and
# wrote the same coverage file. Every C++ file also loads the model's precompiled header, which is
# 130 MB in the large build and takes about a second, so we write files of 60,000 statements
# rather than 20,000.
# Every model of this script is verilated with the same options, so they all compile the same
# run-time library. The first model to need an object of it compiles it, and the others copy it,
# which saves about 30 s of CPU time per model. The copy is newer than the model's makefile, so
# make keeps it.
share_runtime() {
  local model=$1 top=$2 runtime object
  runtime=$(dirname "$(dirname "$model")")/runtime
  mkdir -p "$runtime"
  for object in $(${MAKE:-make} -s -C "$model" -f "V$top.mk" \
    --eval 'runtime_objects: ; @echo $(VK_GLOBAL_OBJS)' runtime_objects); do
    (
      flock 9
      if [[ ! -f $runtime/$object ]]; then
        ${MAKE:-make} -s -C "$model" -f "V$top.mk" "$object" &&
          cp "$model/$object" "$runtime/$object.part" &&
          mv "$runtime/$object.part" "$runtime/$object"
      fi
      cp "$runtime/$object" "$model/$object"
    ) 9> "$runtime/$object.lock" || return
  done
}

if [[ $1 == model ]]; then
  model=$2 build=$3 top=$4 lists=$5
  args=(-f rtl/macros_sim.f -f "rtl/tme_$build.f" "+define+TME_BUILD_${build^^}")
  IFS=, read -ra items <<< "$lists"
  for item in ${items[@]}; do
    if [[ $item == *.f ]]; then args+=(-f "$item"); else args+=("$item"); fi
  done
  mkdir -p "$model"
  TIMEFORMAT='%R %U %S'
  status=0
  {
    time {
      verilator --cc --exe --main --timing --coverage-line --coverage-user --assert -Wno-fatal \
        -Wno-lint -Wno-style --x-assign unique --x-initial unique --output-split-cfuncs 2000 \
        --output-split 60000 --top-module "$top" -Mdir "$model" "${args[@]}" \
        > "$model/build.log" 2>&1 &&
        share_runtime "$model" "$top" >> "$model/build.log" 2>&1 &&
        ${MAKE:-make} -s -C "$model" -f "V$top.mk" OPT_FAST=-O1 >> "$model/build.log" 2>&1 ||
        status=$?
    }
  } 2> "$model/time"
  echo $status > "$model/status"
  if ((status)); then
    tail -20 "$model/build.log"
    exit 1
  fi
  exit
fi

# Builds every model of a test list once. One make call holds all compiles, so the builds share
# JOBS slots instead of each taking JOBS of its own. The unit models wait for the top-level
# models, whose tests are most of the run, so that those get every slot while they compile.
if [[ $1 == build ]]; then
  selected=$2 out=$3
  mkdir -p "$out/models"
  targets=() tops=()
  {
    while read -r _ build top lists _; do
      model=$(model_dir "$out" "$build" "$top" "$lists")
      [[ " ${targets[*]} " == *" $model "* ]] && continue
      targets+=("$model")
      [[ $top == tb ]] && tops+=("$model")
      printf '%s:\n\t+@%s model %s %s %s %s\n' "$model" "$0" "$model" "$build" "$top" "$lists"
    done < "$selected"
    for model in "${targets[@]}"; do
      [[ " ${tops[*]} " == *" $model "* ]] || echo "$model: | ${tops[*]}"
    done
    echo ".PHONY: all ${targets[*]}"
    echo "all: ${targets[*]}"
  } > "$out/models/Makefile"
  exec make -k --no-print-directory -j "${JOBS:-2}" -f "$out/models/Makefile" all \
    > "$out/models/build.log" 2>&1 < /dev/null
fi

# One test from its model, with its own seed, random start state and coverage file. The test
# waits while its model is being built, and fails if the build failed or stopped.
dir=$2 build=$4 top=$5 lists=$6 seed=$7
shift 8
model=$(model_dir "$(dirname "$dir")" "$build" "$top" "$lists")
builder=$(cat "$(dirname "$dir")/models/pid" 2> /dev/null || true)
while [[ ! -f $model/status && -n $builder ]] && kill -0 "$builder" 2> /dev/null; do
  sleep 5
done
if [[ $(cat "$model/status" 2> /dev/null) != 0 || ! -x $model/V$top ]]; then
  echo "no model in $model, see its build.log"
  exit 1
fi
"$model/V$top" "+verilator+seed+$seed" +verilator+rand+reset+2 \
  "+verilator+coverage+file+$dir/coverage.dat" "$@"
