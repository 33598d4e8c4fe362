#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${BUILD:-$root/build/lbist}
mkdir -p "$build"
build=$(cd "$build" && pwd)
seed=${SEED:-1}
jobs_max=${LBIST_JOBS:-3}
builds=${LBIST_BUILDS:-9 4}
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
register_tests="reg_reset reg_refused reg_w1c reg_irq lb2_start_stuck"

# COVERAGE
# With COVERAGE_DATA set to a folder, each simulation writes its data there.
coverage_build=()
coverage_run() { :; }
if [ -n "${COVERAGE_DATA:-}" ]; then
  coverage_build=(--coverage-line --coverage-user)
  coverage_run() { echo "+verilator+coverage+file+$COVERAGE_DATA/unit_lbist_${1#lbist_}.dat"; }
fi

mkdir -p "$build/logs"
rm -f "$build"/logs/*.result

# SOURCES
# The checkers are bound in, so a missing one fails the build instead of
# being left out.
sources=(-f rtl/gd_lbist.f dv/models/fakeram7_256x256.v -f dv/sva/gd_lb_sva.f -f dv/lbist/tb.f)
missing=""
for list in rtl/gd_lbist.f dv/sva/gd_lb_sva.f dv/lbist/tb.f; do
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
  # Generated files above 2 MB are compiled without optimization, because -Os
  # spends minutes on them and they are not where the simulation spends its time.
  local rules="$folder/large_files.mk"
  : >"$rules"
  local source
  for source in "$folder"/*.cpp; do
    case $source in *__Slow.cpp) continue ;; esac
    if [ "$(stat -c %s "$source")" -gt 2097152 ]; then
      local object
      object=$(basename "${source%.cpp}.o")
      printf '%s: OPT_FAST = -O0\n%s: VK_PCH_I_FAST = -include Vtb_lbist__pch.h\n' "$object" "$object" >>"$rules"
    fi
  done
  MAKEFILES="$rules" make -C "$folder" -f Vtb_lbist.mk -j "$jobs_max"
}

build_ok=()
build_one() {
  local m=$1
  if [ -n "$missing" ]; then
    echo "build m$m: missing$missing" >"$build/m$m.build.log"
    return 1
  fi
  verilate "$build/m$m" --timing --assert -Wno-fatal "${coverage_build[@]}" \
    -GM="$m" --top-module tb_lbist -Irtl/include -o tb "${sources[@]}" \
    >"$build/m$m.build.log" 2>&1
}

for m in $builds; do
  if build_one "$m"; then
    build_ok[$m]=1
  else
    build_ok[$m]=0
  fi
done

# CASES
cases_dir="$build/cases"
rm -rf "$cases_dir"
mkdir -p "$cases_dir"
case_files=("$root"/dv/tests/cases/lbist/*.json)
(cd "$root" && python3 dv/model/lb_gen.py -q "${case_files[@]}" -o "$cases_dir") \
  >"$build/gen.log" 2>&1
gen_code=$?

# Prints one line per case: name, build, test.
case_list=$(python3 - "${case_files[@]}" <<'EOF'
import json, os, sys
for path in sys.argv[1:]:
    name = os.path.basename(path)[:-len(".json")]
    try:
        with open(path) as handle:
            description = json.load(handle)
        print(name, description.get("m", 9), description.get("directed", "case"))
    except (OSError, ValueError) as error:
        print(name, "unreadable", "case")
EOF
)

# SIMULATION
# One line per test in logs/NAME.result, printed in order at the end.
simulate() {
  local name=$1 m=$2 test=$3 folder=$4
  local log="$build/logs/$name.log"
  local result="$build/logs/$name.result"
  if [ "${build_ok[$m]:-0}" != 1 ]; then
    echo "FAIL $name: build m$m failed, see $build/m$m.build.log" >"$result"
    return
  fi
  (cd "$build" && timeout 900 "$build/m$m/tb" +test="$test" +name="$name" +case="$folder" \
    +cases="$cases_dir" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    $(coverage_run "$name")) >"$log" 2>&1
  local code=$?
  local line
  line=$(grep -E "^(PASS|FAIL) $name(:|$)" "$log" | head -1)
  if [ "$code" -eq 124 ]; then
    echo "FAIL $name: simulation time-out, see $log" >"$result"
  elif [ -z "$line" ]; then
    echo "FAIL $name: no result line, exit code $code, see $log" >"$result"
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
for m in $builds; do
  for test in $register_tests; do
    name="lbist_${test}_m$m"
    wanted "$name" || continue
    order+=("$name")
    throttle
    simulate "$name" "$m" "$test" "" &
  done
done

while read -r case_name m test; do
  [ -n "$case_name" ] || continue
  name="lbist_$case_name"
  if [ "$m" = 9 ] || [ "$m" = 4 ]; then
    [[ " $builds " == *" $m "* ]] || continue
  fi
  wanted "$name" || continue
  order+=("$name")
  folder="$cases_dir/$case_name"
  reason=$(grep -E "^$case_name: FAIL" "$build/gen.log" | head -1)
  if [ "$m" != 9 ] && [ "$m" != 4 ]; then
    echo "FAIL $name: build m$m does not exist" >"$build/logs/$name.result"
  elif [ -n "$reason" ]; then
    echo "FAIL $name: model: ${reason#*: FAIL }" >"$build/logs/$name.result"
  elif [ ! -f "$folder/result.hex" ]; then
    echo "FAIL $name: no model files (lb_gen exit $gen_code), see $build/gen.log" \
      >"$build/logs/$name.result"
  else
    throttle
    simulate "$name" "$m" "$test" "$folder" &
  fi
done <<<"$case_list"
wait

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
