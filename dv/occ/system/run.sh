#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD:-$root/build/occ_system}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
status=0

# TESTS
# name, build, case (codec and controller), condition chain, clock periods in ps
# (low:high, or pin for every domain) and flow (stages when absent). Each test
# draws its own periods and phases from SEED and its place in the list. A flow
# other than stages uses the sides whose case files exist.
tests=(
  "occ_system_m4_slow_together 4 occ_m4_slow_together -1 1000:10000"
  "occ_system_m4_speed_staggered 4 occ_m4_speed_staggered -1 1000:10000"
  "occ_system_m4_speed_together 4 occ_m4_speed_together -1 1000:10000"
  "occ_system_m4_mixed_staggered 4 occ_m4_mixed_staggered -1 1000:10000"
  "occ_system_m4_cond_slow 4 occ_m4_cond_slow 5 1000:10000"
  "occ_system_m4_cond_source 4 occ_m4_cond_source 5 1000:10000"
  "occ_system_m4_window_bound 4 occ_m4_window_bound -1 pin:10000"
  "occ_system_m9_staggered 9 occ_m9_staggered -1 1000:10000"
  "occ_system_m4_clock_reset 4 occ_m4_clock_reset -1 1000:10000 clock_reset:2:1"
  "occ_system_m4_clock_lost 4 occ_m4_clock_lost -1 1000:10000 clock_lost"
  "occ_system_m4_lbist_reset 4 occ_m4_lbist_reset -1 1000:10000 lbist_reset"
)

# COVERAGE
# With COVERAGE_DATA set to a folder, each simulation writes its data there.
coverage_build=()
coverage_run() { :; }
if [ -n "${COVERAGE_DATA:-}" ]; then
  coverage_build=(--coverage-line --coverage-user)
  coverage_run() { echo "+verilator+coverage+file+$COVERAGE_DATA/unit_$1.dat"; }
fi

mkdir -p "$build"

# SOURCES
# The three RTL lists without repeats, the memory model, every bound checker
# that exists and the bus-functional models. The mux checker is required.
sources=(dv/models/fakeram7_256x256.v)
add_list() {
  local file
  while read -r file; do
    case $file in
      +* | "") ;;
      *)
        if [ -f "$root/$file" ] && [[ " ${sources[*]} " != *" $file "* ]]; then
          sources+=("$file")
        fi
        ;;
    esac
  done <"$root/$1"
}
for file in rtl/gd_codec.f rtl/gd_lbist.f rtl/gd_occ.f; do
  if [ ! -f "$root/$file" ]; then
    echo "FAIL occ_system_build: $file missing"
    exit 1
  fi
  add_list "$file"
done
for file in rtl/gd_codec.v rtl/gd_lbist.v rtl/gd_chain_mux.v rtl/gd_occ.v; do
  if [[ " ${sources[*]} " != *" $file "* ]]; then
    echo "FAIL occ_system_build: $file missing"
    exit 1
  fi
done
for file in dv/sva/gd_sva.f dv/sva/gd_lb_sva.f dv/sva/gd_occ_sva.f; do
  [ -f "$root/$file" ] && add_list "$file"
done
if [ -f "$root/dv/sva/gd_chain_mux_chk.sv" ]; then
  [[ " ${sources[*]} " != *" dv/sva/gd_chain_mux_chk.sv "* ]] && sources+=(dv/sva/gd_chain_mux_chk.sv)
else
  echo "FAIL occ_system_build: dv/sva/gd_chain_mux_chk.sv missing"
  exit 1
fi
sources+=(dv/tb/gd_tb_apb.sv dv/tb/gd_tb_tester.sv dv/occ/system/gd_occ_sys_chains.sv
  dv/occ/system/gd_occ_sys_tb.sv)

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
      printf '%s: OPT_FAST = -O0\n%s: VK_PCH_I_FAST = -include Vgd_occ_sys_tb__pch.h\n' "$object" "$object" >>"$rules"
    fi
  done
  MAKEFILES="$rules" make -C "$folder" -f Vgd_occ_sys_tb.mk -j "$jobs"
}

# VECTORS
# One folder per case and side. A generator that gives no success line for its
# case fails the test that uses it.
codec_vectors() {
  local case=$1
  local folder="$build/codec/$case"
  rm -rf "$folder"
  mkdir -p "$folder"
  (cd "$root" && python3 dv/model/gd_gen.py "dv/tests/cases/occ_system/codec/$case.json" -o "$folder") \
    >"$folder.log" 2>&1
  grep -qE "^$case: [0-9]+ cycles, " "$folder.log" && ! grep -q "^$case: FAIL" "$folder.log"
}

lbist_vectors() {
  local case=$1
  local folder="$build/lbist"
  rm -rf "${folder:?}/$case"
  mkdir -p "$folder"
  (cd "$root" && python3 dv/model/lb_gen.py "dv/tests/cases/occ_system/lbist/$case.json" -o "$folder") \
    >"$folder/$case.log" 2>&1
  grep -qE "^$case: [0-9]+ cycles, " "$folder/$case.log" && ! grep -q "^$case: FAIL" "$folder/$case.log"
}

declare -A generated
for test in "${tests[@]}"; do
  read -r name m case _ _ flow <<<"$test"
  for side in codec lbist; do
    if [ -n "$flow" ] && [ ! -f "$root/dv/tests/cases/occ_system/$side/$case.json" ]; then
      generated[${side}_$case]=none
    elif "${side}_vectors" "$case"; then
      generated[${side}_$case]=ok
    else
      generated[${side}_$case]=bad
    fi
  done
done

# BUILDS AND RUNS
run_build() {
  local m=$1
  local folder="$build/m$m"
  mkdir -p "$folder"
  if ! verilate "$folder/obj" --timing --assert -Wno-fatal --timescale 1ns/1ps \
    "${coverage_build[@]}" -GM="$m" --top-module gd_occ_sys_tb \
    -Irtl/include -Idv/tb -Idv/occ/system -y rtl -o tb "${sources[@]}" \
    >"$folder/build.log" 2>&1; then
    for test in "${tests[@]}"; do
      read -r name build_m _ <<<"$test"
      [ "$build_m" = "$m" ] && echo "FAIL $name: build failed, see $folder/build.log"
    done
    return
  fi
  local index=0
  for test in "${tests[@]}"; do
    read -r name build_m case cond_chain periods flow <<<"$test"
    index=$((index + 1))
    [ "$build_m" = "$m" ] || continue
    if [ "${generated[codec_$case]}" = bad ]; then
      echo "FAIL $name: codec vectors of $case failed, see $build/codec/$case.log"
      continue
    fi
    if [ "${generated[lbist_$case]}" = bad ]; then
      echo "FAIL $name: controller vectors of $case failed, see $build/lbist/$case.log"
      continue
    fi
    local folders=(+flow="${flow:-stages}")
    [ "${generated[codec_$case]}" = ok ] && folders+=(+codec="$build/codec/$case")
    [ "${generated[lbist_$case]}" = ok ] && folders+=(+lbist="$build/lbist/$case")
    local clocks
    if [ "${periods%%:*}" = pin ]; then
      clocks=(+period_pin="${periods#*:}")
    else
      clocks=(+period_low="${periods%%:*}" +period_high="${periods#*:}")
    fi
    timeout 900 "$folder/obj/tb" "${folders[@]}" \
      +cond_chain="$cond_chain" "${clocks[@]}" +name="$name" +verilator+rand+reset+2 \
      +verilator+seed+"$((seed * 100 + index))" $(coverage_run "$name") >"$folder/$name.log" 2>&1
    local code=$?
    grep -E '^(PASS|FAIL) ' "$folder/$name.log"
    if [ "$code" -eq 124 ]; then
      echo "FAIL $name: simulation time-out"
    elif grep -qE '^(%Error|ERROR)' "$folder/$name.log"; then
      echo "FAIL $name: $(grep -m1 -E '^(%Error|ERROR)' "$folder/$name.log")"
    elif [ "$code" -ne 0 ] || ! grep -qx "PASS $name" "$folder/$name.log"; then
      echo "FAIL $name: simulation ended with code $code, see $folder/$name.log"
    fi
  done
}

run_build 9 >"$build/m9.out" &
run_build 4 >"$build/m4.out" &
wait
cat "$build/m9.out" "$build/m4.out"
if grep -q '^FAIL' "$build/m9.out" "$build/m4.out"; then
  status=1
fi
exit $status
