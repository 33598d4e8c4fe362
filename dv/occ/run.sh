#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${BUILD:-$root/build/occ}
mkdir -p "$build"
build=$(cd "$build" && pwd)
seed=${SEED:-1}
jobs_max=${JOBS:-2}
[[ $jobs_max =~ ^[1-9][0-9]*$ ]] || jobs_max=2
builds=${OCC_BUILDS:-4 2}
sim_timeout=${OCC_TIMEOUT:-600}
patterns=("$@")

# SELECTION
# Arguments are substrings of test names. With none, every test runs.
wanted() {
  [ ${#patterns[@]} -eq 0 ] && return 0
  local pattern
  for pattern in "${patterns[@]}"; do
    [[ $1 == *"$pattern"* ]] && return 0
  done
  return 1
}
directed_tests="reg_reset err_w1c mission slow_capture shift_pulses first_access"

# COVERAGE
# With COVERAGE_DATA set to a folder, each simulation writes its data there.
coverage_build=()
coverage_run() { :; }
if [ -n "${COVERAGE_DATA:-}" ]; then
  coverage_build=(--coverage-line --coverage-user)
  coverage_run() { echo "+verilator+coverage+file+$COVERAGE_DATA/unit_occ_${1#occ_}.dat"; }
fi

mkdir -p "$build/logs"
rm -f "$build"/logs/*.result

# SOURCES
# The checkers are bound in, so a missing list or file fails the build
# instead of being left out.
sources=(-f rtl/gd_occ.f -f dv/sva/gd_occ_sva.f -f dv/occ/tb.f)
missing=""
for list in rtl/gd_occ.f dv/sva/gd_occ_sva.f dv/occ/tb.f; do
  if [ ! -f "$root/$list" ]; then
    missing="$missing $list"
    continue
  fi
  while read -r file; do
    case $file in
      +* | -* | "") ;;
      *) [ -f "$root/$file" ] || missing="$missing $file" ;;
    esac
  done <"$root/$list"
done

# BUILD REUSE
# Verilator is given relative paths, so that another copy of the tree generates
# the same C++. A folder built with other options is cleared, an empty one is
# seeded from the same build in GD_REUSE_ROOT, and files whose text did not
# change keep their old times, so make recompiles only what a source edit reached.
verilate() {
  local folder=$1
  shift
  local flags="$* MAKEFLAGS=${MAKEFLAGS:-}"
  local reuse="${GD_REUSE_ROOT:-}/${folder#"$root"/}"
  if [ -d "$folder" ] && [ "$(cat "$folder/flags.txt" 2>/dev/null)" != "$flags" ]; then
    rm -rf "$folder"
  fi
  if [ -n "${GD_REUSE_ROOT:-}" ] && [ ! -d "$folder" ] &&
    [ "$(cat "$reuse/flags.txt" 2>/dev/null)" = "$flags" ]; then
    cp -a "$reuse" "$folder"
  fi
  rm -rf "$folder.before"
  mkdir -p "$folder" "$folder.before"
  cp -p "$folder"/*.cpp "$folder"/*.h "$folder"/*.mk "$folder.before"/ 2>/dev/null
  (cd "$root" && verilator --cc --exe --main -Mdir "$folder" "$@") || return 1
  echo "$flags" >"$folder/flags.txt"
  for before in "$folder.before"/*; do
    [ -e "$before" ] || continue
    if cmp -s "$before" "$folder/${before##*/}"; then
      touch -r "$before" "$folder/${before##*/}"
    fi
  done
  rm -rf "$folder.before"
  make -C "$folder" -f Vtb_occ.mk -j 1
}

build_one() {
  local ndom=$1
  if [ -n "$missing" ]; then
    echo "build n$ndom: missing$missing" >"$build/n$ndom.build.log"
    return 1
  fi
  verilate "$build/n$ndom" --timing --assert -Wno-fatal --timescale 1ns/1ps \
    "${coverage_build[@]}" -GNDOM="$ndom" --top-module tb_occ -Irtl/include -o tb \
    "${sources[@]}" >"$build/n$ndom.build.log" 2>&1
}

# The two builds run beside each other and beside the case writer.
declare -A build_ok
declare -A build_job
for ndom in $builds; do
  build_one "$ndom" &
  build_job[$ndom]=$!
done

# CASES
# One writer process per case, so that a case the model fails is a FAIL of
# that case only.
cases_dir="$build/cases"
rm -rf "$cases_dir" "$build/gen"
mkdir -p "$cases_dir" "$build/gen"
case_files=("$root"/dv/tests/cases/occ/*.json)
[ -e "${case_files[0]}" ] || case_files=()
if [ ${#case_files[@]} -gt 0 ]; then
  printf '%s\0' "${case_files[@]}" | (cd "$root" && xargs -0 -n 1 -P "$jobs_max" sh -c \
    'n=${3##*/}; python3 dv/model/occ_gen.py "$3" -o "$1" >"$2/$n.log" 2>&1 ||
     { echo "${n%.json}: FAIL model exit $?" >>"$2/$n.log"; exit 1; }' model "$cases_dir" "$build/gen")
fi
for file in "${case_files[@]}"; do
  if [ -f "$build/gen/${file##*/}.log" ]; then
    cat "$build/gen/${file##*/}.log"
  else
    echo "$(basename "$file" .json): FAIL model not run"
  fi
done >"$build/gen.log"

for ndom in $builds; do
  if wait "${build_job[$ndom]}"; then
    build_ok[$ndom]=1
  else
    build_ok[$ndom]=0
  fi
done

# Prints one line per case: name and build.
case_list=$(python3 - "${case_files[@]}" <<'PYTHON'
import json, os, sys
for path in sys.argv[1:]:
    name = os.path.basename(path)[:-len(".json")]
    try:
        with open(path) as handle:
            print(name, json.load(handle).get("ndom", "unknown"))
    except (OSError, ValueError):
        print(name, "unreadable")
PYTHON
)

# SIMULATION
# One line per test in logs/NAME.result, printed in order at the end.
simulate() {
  local name=$1 ndom=$2 test=$3 folder=$4
  local log="$build/logs/$name.log"
  local result="$build/logs/$name.result"
  if [ "${build_ok[$ndom]:-0}" != 1 ]; then
    echo "FAIL $name: build n$ndom failed, see $build/n$ndom.build.log" >"$result"
    return
  fi
  # shellcheck disable=SC2046
  (cd "$build" && timeout "$sim_timeout" "$build/n$ndom/tb" +test="$test" +name="$name" \
    +case="$folder" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    $(coverage_run "$name")) >"$log" 2>&1
  local code=$?
  local line
  line=$(grep -E "^(PASS|FAIL) $name(:|$)" "$log" | head -1)
  if [ "$code" -eq 124 ]; then
    echo "FAIL $name: simulation time-out after ${sim_timeout} s, see $log" >"$result"
  elif [ -z "$line" ]; then
    echo "FAIL $name: no result line, exit code $code, $(grep -m1 -E '^ERROR|%Error' "$log")" \
      >"$result"
  elif [ "${line%% *}" = PASS ] && grep -q '^ERROR' "$log"; then
    echo "FAIL $name: $(grep -m1 '^ERROR' "$log")" >"$result"
  elif [ "${line%% *}" = PASS ] && [ "$code" -ne 0 ]; then
    echo "FAIL $name: exit code $code, see $log" >"$result"
  else
    echo "$line" >"$result"
  fi
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
}

order=()
for ndom in $builds; do
  for test in $directed_tests; do
    name="occ_${test}_n$ndom"
    wanted "$name" || continue
    order+=("$name")
    throttle
    simulate "$name" "$ndom" "$test" "" &
  done
done

while read -r case_name ndom; do
  [ -n "$case_name" ] || continue
  name="occ_$case_name"
  wanted "$name" || continue
  if [ "$ndom" = 4 ] || [ "$ndom" = 2 ]; then
    [[ " $builds " == *" $ndom "* ]] || continue
  fi
  order+=("$name")
  folder="$cases_dir/$case_name"
  reason=$(grep -E "^$case_name: FAIL" "$build/gen.log" | head -1)
  if [ "$ndom" = unreadable ]; then
    echo "FAIL $name: case file unreadable" >"$build/logs/$name.result"
  elif [ "$ndom" != 4 ] && [ "$ndom" != 2 ]; then
    echo "FAIL $name: build n$ndom does not exist" >"$build/logs/$name.result"
  elif [ -n "$reason" ]; then
    echo "FAIL $name: model: ${reason#*: FAIL }" >"$build/logs/$name.result"
  elif [ ! -f "$folder/cycles.hex" ]; then
    echo "FAIL $name: no vector files, see $build/gen.log" >"$build/logs/$name.result"
  else
    throttle
    simulate "$name" "$ndom" case "$folder" &
  fi
done <<<"$case_list"
wait

# A run with no case to play checks less than it should.
if [ ${#patterns[@]} -eq 0 ] && [ ${#case_files[@]} -eq 0 ]; then
  echo "FAIL occ_cases: no case in dv/tests/cases/occ" >"$build/logs/occ_cases.result"
  order+=(occ_cases)
fi

status=0
for name in "${order[@]}"; do
  if [ -f "$build/logs/$name.result" ]; then
    cat "$build/logs/$name.result"
  else
    echo "FAIL $name: no result"
  fi
done | tee "$build/results.txt"
if grep -q '^FAIL' "$build/results.txt"; then
  status=1
fi
exit $status
