#!/usr/bin/env bash
# Runs the tests of dv/tests.list through a simulator hook and prints the tally
set -uo pipefail

usage() {
  echo "usage: $0 -s 'HOOK [ARGS]' -o OUT_DIR [-n TEST].." >&2
  exit 2
}

hook='' out='' names=()
while getopts s:o:n: opt; do
  case $opt in
    s) hook=$OPTARG ;;
    o) out=$OPTARG ;;
    n) names+=("$OPTARG") ;;
    *) usage ;;
  esac
done
[[ -n $hook && -n $out ]] || usage
list=${TEST_LIST:-dv/tests.list}
known=${KNOWN_ISSUES:-dv/known_issues.txt}
export hook out limit=${TEST_TIMEOUT:-1800}

# Selected lines, without comments and blank lines
mkdir -p "$out"
grep -v -E '^[[:space:]]*(#|$)' "$list" > "$out/selected" || true
if ((${#names[@]})); then
  grep -E "^[[:space:]]*($(IFS='|'; echo "${names[*]}"))[[:space:]]" "$out/selected" > "$out/named" || true
  mv "$out/named" "$out/selected"
fi
duplicates=$(awk '{print $1}' "$out/selected" | sort | uniq -d)
if [[ -n $duplicates ]]; then
  echo "duplicate test names: $duplicates" >&2
  exit 2
fi

# The long runs start first, then the top-level tests of the large build and of the builds made
# from it, which take several times as long as those of the small build, and the unit tests last,
# so that no long run is left alone at the end. The long runs on tiles lead, because their
# pictures are twice as wide as those of the other long runs. Within each group the runs from
# unknown values go first, being the slower. TEST_ORDER=list keeps the order of a list that was
# written for its own run, as the coverage run's list is.
if [[ ${TEST_ORDER:-} == list ]]; then
  cp "$out/selected" "$out/order"
else
  awk '{print (/ \+long/ ? (/ \+test=top_tile_/ ? 0 : 1) : $3 !~ /^tb(_tile2)?$/ ? 4 : $2 != "small" ? 2 : 3),
         ($6 == "-" ? 0 : 1), NR, $0}' \
    "$out/selected" | sort -k1,1n -k2,2n -k3,3n | cut -d' ' -f4- > "$out/order"
fi

# One folder per test, holding its log and exit code
run_one() {
  local name build top lists seed state plusargs
  read -r name build top lists seed state plusargs <<< "$1"
  local dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  if [[ ! $build =~ ^(small|large|tile|tile2)$ || ! $seed =~ ^[0-9]+$ || -z $state ]]; then
    echo "malformed line: $1" > "$dir/log"
    echo 2 > "$dir/rc"
    return
  fi
  # Wall, user and system seconds of the test and its children go to its time file
  local TIMEFORMAT='%R %U %S' status
  {
    time {
      # shellcheck disable=SC2086
      timeout "$limit" $hook "$dir" "$name" "$build" "$top" "$lists" "$seed" "$state" $plusargs \
        > "$dir/log" 2>&1 < /dev/null
      status=$?
    }
  } 2> "$dir/time"
  echo $status > "$dir/rc"
}
export -f run_one

xargs -d '\n' -r -P "${JOBS:-$(nproc)}" -I{} bash -c 'run_one "$1"' _ {} < "$out/order"

# Tally with each test's wall and CPU seconds; a listed known issue may fail without failing the run
passed=0 failed=0 known_failed=0 cpu_total=0
while read -r name _; do
  rc=$(cat "$out/$name/rc" 2>/dev/null || echo none)
  read -r wall user system 2> /dev/null < "$out/$name/time" || wall=- user=0 system=0
  cpu=$(awk -v user="$user" -v sys="$system" 'BEGIN {printf "%.0f", user + sys}')
  cpu_total=$((cpu_total + cpu))
  seconds=$(printf '%6s s %6s s CPU' "${wall%.*}" "$cpu")
  reason="exit $rc"
  [[ $rc == 124 ]] && reason="timed out after $limit s"
  if [[ $rc == 0 ]]; then
    printf 'PASS  %-36s %s\n' "$name" "$seconds"
    passed=$((passed + 1))
  elif [[ -f $known ]] && grep -q -E "^$name([[:space:]]|$)" "$known"; then
    printf 'KNOWN %-36s %s (%s, %s)\n' "$name" "$seconds" "$reason" "$out/$name/log"
    known_failed=$((known_failed + 1))
  else
    printf 'FAIL  %-36s %s (%s, %s)\n' "$name" "$seconds" "$reason" "$out/$name/log"
    failed=$((failed + 1))
  fi
done < "$out/selected"
((known_failed)) && echo "$known_failed known issues failed as listed"
echo "tests took $cpu_total s of CPU time"
echo "$passed passed, $failed failed"
((failed == 0))
