#!/usr/bin/env bash
# Runs every proof of formal/*.sby and fails unless each of its tasks passes
set -uo pipefail

out=$(realpath -m "${1:?usage: $0 OUT_DIR}")
limit=${FORMAL_TIMEOUT:-900}
cd "$(dirname "$0")"
mkdir -p "$out"

for tool in sby yosys yosys-abc; do
  command -v $tool > /dev/null || { echo "missing tool: $tool" >&2; exit 1; }
done
shopt -s nullglob
files=(*.sby)
((${#files[@]})) || { echo "no proofs in $PWD" >&2; exit 1; }

# abc can hang when TMPDIR is a long path, so keep its scratch files in /tmp
export TMPDIR=/tmp

# One work folder per task; a file without tasks gets a folder named after it
folders() {
  local name=${1%.sby} tasks
  tasks=$(sby --dumptasks "$1")
  if [[ -z $tasks ]]; then
    echo "$out/$name"
  else
    for task in $tasks; do echo "$out/${name}_$task"; done
  fi
}

start=$SECONDS
for file in "${files[@]}"; do
  name=${file%.sby}
  if [[ -z $(sby --dumptasks "$file") ]]; then
    timeout "$limit" sby -f -d "$out/$name" "$file" > "$out/$name.log" 2>&1 &
  else
    timeout "$limit" sby -f --prefix "$out/$name" "$file" > "$out/$name.log" 2>&1 &
  fi
done
wait

# A task passes only with a PASS status; an engine that found a counterexample but could not
# write its trace still counts as failed
passed=0 failed=0
for file in "${files[@]}"; do
  for dir in $(folders "$file"); do
    read -r status _ < "$dir/status" 2> /dev/null || status=none
    seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$/\1/p' "$dir/logfile.txt" 2> /dev/null)
    if [[ $status == PASS ]]; then
      printf 'PASS  %-28s %5s s  %s\n' "$(basename "$dir")" "${seconds:--}" \
        "$(sed -n -e 's/^mode *//p' -e 's/^depth */depth /p' "$dir/config.sby" | paste -sd ' ')"
      passed=$((passed + 1))
    else
      grep -q 'returned FAIL' "$dir/logfile.txt" 2> /dev/null && status=FAIL
      printf 'FAIL  %-28s %5s s  %s, %s\n' "$(basename "$dir")" "${seconds:--}" "$status" \
        "$dir/logfile.txt"
      failed=$((failed + 1))
    fi
  done
done
echo "proofs took $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
((failed == 0))
