#!/usr/bin/env bash
# Compiles and runs one test in the simulator: DIR NAME BUILD TOP LISTS SEED STATE [PLUSARGS]
set -euo pipefail
dir=$1 build=$3 top=$4 lists=$5 seed=$6 state=$7
shift 7

# C sources are taken out of the lists and built apart, see below
args=(-f rtl/macros_sim.f -f "rtl/tme_$build.f" "+define+TME_BUILD_${build^^}")
sources=()
mkdir -p "$dir/lists"
IFS=, read -ra items <<< "$lists"
for item in ${items[@]}; do
  if [[ $item == *.f ]]; then
    copy=$dir/lists/${#args[@]}.f
    grep -v -E '\.c[[:space:]]*$' "$item" > "$copy" || true
    sources+=($(grep -E '\.c[[:space:]]*$' "$item" || true))
    args+=(-f "$copy")
  elif [[ $item == *.c ]]; then
    sources+=("$item")
  else
    args+=("$item")
  fi
done
if [[ $state != - ]]; then
  args+=("--two-state=random:$seed" --two-state-module "$state")
fi

# The simulator would compile the C sources again for every test, so the first test of a run
# builds them into a library of the run's folder, named by their contents, and the others load it.
# A compile without a run takes them as they are.
if [[ " $* " == *" --lint-only "* ]]; then
  args+=("${sources[@]}")
elif ((${#sources[@]})); then
  folders=$(printf '%s\n' "${sources[@]}" | xargs -n1 dirname | sort -u)
  # shellcheck disable=SC2086
  key=$({
    cat "${sources[@]}"
    find $folders -maxdepth 1 -name '*.h' | sort | xargs -r cat
  } | sha1sum | cut -c1-16)
  library=$(realpath -m "$dir/../dpi/$key")
  mkdir -p "${library%/*}"
  flock "$library.lock" bash -c '[[ -s $1.so ]] ||
    { cc -w -O1 -shared -fPIC -o "$1.$$.so" "${@:2}" && mv "$1.$$.so" "$1.so"; }' \
    _ "$library" "${sources[@]}"
  args+=(-sv_lib "$library")
fi

# Each test gets one thread, the long runs too, since eight tests already fill the cores. A second
# thread cost a long run 5% to 25% more CPU time, and with the cores full it ran no faster.
args+=(--threads "${SIM_THREADS:-1}" --build-threads 1)

exec poppy sim "${args[@]}" --top "$top" --seed "$seed" "$@"
