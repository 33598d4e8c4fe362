#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${BUILD:-$root/build/mbist}
mkdir -p "$build"
build=$(cd "$build" && pwd)
seed=${SEED:-1}
jobs_max=${MBIST_JOBS:-2}
[[ $jobs_max =~ ^[1-9][0-9]*$ ]] || jobs_max=2
builds=${MBIST_BUILDS:-full reduced}
patterns=("$@")

# JOB LIMIT
# run_tests.py names a file in MBIST_JOBS_FILE and raises the limit in it once
# its other work has ended, so the limit is read again before each simulation.
job_limit() {
  local limit
  [ -n "${MBIST_JOBS_FILE:-}" ] || return 0
  limit=$(cat "$MBIST_JOBS_FILE" 2>/dev/null)
  if [[ $limit =~ ^[1-9][0-9]*$ ]]; then
    jobs_max=$limit
  fi
}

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
directed_tests="reg_reset reg_refused err_w1c err_drop_clear irq prog_errors fn_unselected
  fn_dropped abort_passes abort_edges abort_raw_end mb2_reset_raw mb2_reset_verify mb2_reset_pause
  preset_run rst_traffic both_resets mb1_poweron mb1_restart mb1_auto_late mb3_extend mb3_fresh mb3_cut
  mb4_empty_fields mb4_unselected mb5_preset"

declare -A parameters=([full]="-GNMEM=4 -GADDR_W=11" [reduced]="-GNMEM=2 -GADDR_W=5")

# COVERAGE
# With COVERAGE_DATA set to a folder, each simulation writes its data there.
coverage_build=()
coverage_run() { :; }
if [ -n "${COVERAGE_DATA:-}" ]; then
  coverage_build=(--coverage-line --coverage-user)
  coverage_run() { echo "+verilator+coverage+file+$COVERAGE_DATA/unit_mbist_${1#mbist_}.dat"; }
fi

mkdir -p "$build/logs"
rm -f "$build"/logs/*.result

# SOURCES
# The storage models of the testbench replace the macro model and the
# reduced build's array, so gd_mb_array.v is taken out of the RTL list.
grep -v 'gd_mb_array\.v' "$root/rtl/gd_mbist.f" >"$build/rtl.f"
rtl_list=$build/rtl.f
[[ $rtl_list == "$root"/* ]] && rtl_list=${rtl_list#"$root"/}
sources=(-f "$rtl_list" -f dv/sva/gd_mb_sva.f -f dv/mbist/tb.f)
missing=""
for list in rtl/gd_mbist.f dv/sva/gd_mb_sva.f dv/mbist/tb.f; do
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
}

# KEPT BUILDS
# With MBIST_REUSE_BUILD=1 a testbench is not built again while its flags and
# the text of every listed source and include folder match sources.stamp, and
# the case files are not written again while gen.stamp matches. The seed sweep
# sets it, because neither changes between its runs.
source_stamp() {
  local list file
  for list in "$rtl_list" dv/sva/gd_mb_sva.f dv/mbist/tb.f; do
    echo "$list"
    cat "$list"
    while read -r file; do
      case $file in
        +incdir+*) cat "${file#+incdir+}"/* ;;
        +* | -* | "") ;;
        *) cat "$file" ;;
      esac
    done <"$list"
  done 2>/dev/null | sha1sum
}

# Generated files above 2 MB are compiled without optimization, because -Os
# spends many minutes on the testbench's one large function and it is not
# where the simulation spends its time.
build_one() {
  local size=$1
  local folder="$build/$size"
  if [ -n "$missing" ]; then
    echo "build $size: missing$missing" >"$build/$size.build.log"
    return 1
  fi
  local stamp
  stamp=$(
    echo "$size ${parameters[$size]} ${coverage_build[*]} MAKEFLAGS=${MAKEFLAGS:-}"
    verilator --version
    cd "$root" && source_stamp
  )
  if [ "${MBIST_REUSE_BUILD:-}" = 1 ] && [ -x "$folder/tb" ] &&
    [ "$(cat "$folder/sources.stamp" 2>/dev/null)" = "$stamp" ]; then
    echo "build $size: kept, sources and flags unchanged" >"$build/$size.build.log"
    return 0
  fi
  rm -f "$folder/sources.stamp"
  {
    # shellcheck disable=SC2086
    verilate "$folder" --timing --assert -Wno-fatal "${coverage_build[@]}" ${parameters[$size]} \
      --top-module tb_mbist -Irtl/include -o tb "${sources[@]}" || return 1
    local rules="$folder/large_files.mk"
    : >"$rules"
    local source object
    for source in "$folder"/*.cpp; do
      case $source in *__Slow.cpp) continue ;; esac
      if [ "$(stat -c %s "$source")" -gt 2097152 ]; then
        object=$(basename "${source%.cpp}.o")
        printf '%s: OPT_FAST = -O0\n%s: VK_PCH_I_FAST = -include Vtb_mbist__pch.h\n' \
          "$object" "$object" >>"$rules"
      fi
    done
    MAKEFILES="$rules" make -C "$folder" -f Vtb_mbist.mk -j 2 || return 1
    if [ "${MBIST_REUSE_BUILD:-}" = 1 ]; then
      echo "$stamp" >"$folder/sources.stamp"
    fi
  } >"$build/$size.build.log" 2>&1
}

# Both sizes build beside each other and beside the model writing the case
# files, because those three steps take most of the time before the first test.
declare -A build_ok
declare -A build_job
for size in $builds; do
  build_one "$size" &
  build_job[$size]=$!
done

# CASES
# The files of an unchanged case set and model are copied from the same build
# folder in GD_REUSE_ROOT.
case_stamp() {
  local file
  for file in "$@" "$root"/dv/model/*.py; do
    echo "${file##*/}"
    cat "$file"
  done | sha1sum
}

generate_cases() {
  local reuse="${GD_REUSE_ROOT:-}/${build#"$root"/}"
  local stamp
  stamp=$(case_stamp "$@")
  if [ "${MBIST_REUSE_BUILD:-}" = 1 ] && [ -f "$build/gen.log" ] &&
    [ "$(cat "$build/gen.stamp" 2>/dev/null)" = "$stamp" ]; then
    return 0
  fi
  rm -f "$build/gen.stamp"
  rm -rf "$cases_dir" "$build/gen"
  mkdir -p "$cases_dir"
  if [ -n "${GD_REUSE_ROOT:-}" ] && [ "$(cat "$reuse/gen.stamp" 2>/dev/null)" = "$stamp" ]; then
    cp -a "$reuse/cases/." "$cases_dir"/ && cp -p "$reuse/gen.log" "$build/gen.log" && return 0
  fi

  # The model writes up to the job limit of cases at a time, one process and
  # log each, because it is the longest step before the first test. gen.log
  # joins the logs in case order. A failing process notes its exit code in its
  # log and exits 1, so that xargs goes on with the other cases.
  mkdir -p "$build/gen"
  job_limit
  printf '%s\0' "$@" | (cd "$root" && xargs -0 -n 1 -P "$jobs_max" sh -c \
    'n=${3##*/}; python3 dv/model/mb_gen.py "$3" -o "$1" >"$2/$n.log" 2>&1 ||
     { echo "${n%.json}: FAIL model exit $?" >>"$2/$n.log"; exit 1; }' model "$cases_dir" "$build/gen")
  local code=$? file
  for file in "$@"; do
    if [ -f "$build/gen/${file##*/}.log" ]; then
      cat "$build/gen/${file##*/}.log"
    else
      echo "$(basename "$file" .json): FAIL model not run"
    fi
  done >"$build/gen.log"
  rm -rf "$build/gen"
  [ $code -eq 0 ] || return 1
  echo "$stamp" >"$build/gen.stamp"
}

cases_dir="$build/cases"
if [ "${MBIST_REUSE_BUILD:-}" != 1 ]; then
  rm -rf "$cases_dir"
fi
mkdir -p "$cases_dir"
# MBIST_CASES names another folder of case files, such as a set of random cases.
case_source=${MBIST_CASES:-$root/dv/tests/cases/mbist}
case_files=("$case_source"/*.json)
[ -e "${case_files[0]}" ] || case_files=()
gen_code=0
if [ ${#case_files[@]} -gt 0 ]; then
  generate_cases "${case_files[@]}"
  gen_code=$?
fi

for size in $builds; do
  if wait "${build_job[$size]}"; then
    build_ok[$size]=1
  else
    build_ok[$size]=0
  fi
done

# Prints one line per case: name, test and length in cycles.
case_list=$(python3 - "$cases_dir" "${case_files[@]}" <<'PYTHON'
import json, os, sys
for path in sys.argv[2:]:
    name = os.path.basename(path)[:-len(".json")]
    try:
        with open(os.path.join(sys.argv[1], name, "case.hex")) as handle:
            cycles = int(handle.read().split()[6], 16)
    except (OSError, ValueError, IndexError):
        cycles = 0
    try:
        with open(path) as handle:
            print(name, json.load(handle).get("directed", "case"), cycles)
    except (OSError, ValueError):
        print(name, "unreadable", cycles)
PYTHON
)
listed=$(grep -c . <<<"$case_list")

# SIMULATION
# One line per test in logs/NAME.result, printed in order at the end.
simulate() {
  local name=$1 size=$2 test=$3 folder=$4
  local log="$build/logs/$name.log"
  local result="$build/logs/$name.result"
  if [ "${build_ok[$size]:-0}" != 1 ]; then
    echo "FAIL $name: build $size failed, see $build/$size.build.log" >"$result"
    return
  fi
  # shellcheck disable=SC2046
  (cd "$build" && timeout 1200 "$build/$size/tb" +test="$test" +name="$name" +case="$folder" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" $(coverage_run "$name")) >"$log" 2>&1
  local code=$?
  local line
  line=$(grep -E "^(PASS|FAIL) $name(:|$)" "$log" | head -1)
  if [ "$code" -eq 124 ]; then
    echo "FAIL $name: simulation time-out, see $log" >"$result"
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
  job_limit
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
    job_limit
  done
}

# FAIL FAST
# With GD_FAIL_FAST=1 no test starts after the first failure, and the tests
# already running finish.
stopped=0
stop_here() {
  [ "${GD_FAIL_FAST:-}" = 1 ] || return 1
  throttle
  grep -qs '^FAIL' "$build"/logs/*.result || return 1
  stopped=1
}

order=()
for size in $builds; do
  for test in $directed_tests; do
    name="mbist_${test}_$size"
    wanted "$name" || continue
    stop_here && break 2
    order+=("$name")
    throttle
    simulate "$name" "$size" "$test" "" &
  done
done

# The cases start the longest first, and their results are listed in file
# order. With GD_FAIL_FAST=1 they start in file order, so that a run stops at
# the same failure.
start_list=$case_list
[ "${GD_FAIL_FAST:-}" = 1 ] || start_list=$(sort -s -k3,3nr <<<"$case_list")
declare -A started
while read -r case_name test _; do
  [ -n "$case_name" ] || continue
  name="mbist_$case_name"
  wanted "$name" || continue
  folder="$cases_dir/$case_name"
  size=unknown
  if [ -f "$folder/case.hex" ]; then
    case $(head -2 "$folder/case.hex" | tr '\n' ' ') in
      "00000004 0000000b ") size=full ;;
      "00000002 00000005 ") size=reduced ;;
    esac
  fi
  if [ "$size" != unknown ] && [[ " $builds " != *" $size "* ]]; then
    continue
  fi
  if [ $stopped = 1 ] || stop_here; then
    break
  fi
  started[$name]=1
  reason=$(grep -E "^$case_name: FAIL" "$build/gen.log" | head -1)
  if [ "$test" = unreadable ]; then
    echo "FAIL $name: case file unreadable" >"$build/logs/$name.result"
  elif [ -n "$reason" ]; then
    echo "FAIL $name: model: ${reason#*: FAIL }" >"$build/logs/$name.result"
  elif [ ! -f "$folder/case.hex" ]; then
    echo "FAIL $name: no model files (mb_gen exit $gen_code), see $build/gen.log" \
      >"$build/logs/$name.result"
  elif [ "$size" = unknown ]; then
    echo "FAIL $name: the case fits neither build" >"$build/logs/$name.result"
  else
    throttle
    simulate "$name" "$size" "$test" "$folder" &
  fi
done <<<"$start_list"
wait
while read -r case_name _; do
  if [ -n "${started[mbist_$case_name]:-}" ]; then
    order+=("mbist_$case_name")
  fi
done <<<"$case_list"
if [ "$listed" -ne ${#case_files[@]} ]; then
  echo "FAIL mbist_case_list: $listed of ${#case_files[@]} case files listed" \
    >"$build/logs/mbist_case_list.result"
  order+=(mbist_case_list)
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
[ $stopped = 0 ] || echo "no test started after the first failure"
exit $status
