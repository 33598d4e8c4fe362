#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD:-$root/build/lbist_system}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
status=0

# TESTS
# name, build, codec case, controller case, controller reset point
tests=(
  "lbist_system_m4_pass 4 m4_random_s1 sys_m4_pass none"
  "lbist_system_m4_faults 4 m4_chains_7_8 sys_m4_faults none"
  "lbist_system_m4_reset_load 4 m4_random_s1 sys_m4_pass load"
  "lbist_system_m4_reset_capture 4 m4_chains_7_8 sys_m4_faults capture"
  "lbist_system_m4_abort 4 m4_random_s1 sys_m4_abort none"
  "lbist_system_m9_pass 9 hits_w5 sys_m9_pass none"
  "lbist_system_m9_reset_capture 9 hits_w5 sys_m9_pass capture"
  "lbist_system_m9_reset_load 9 hits_w5 sys_m9_pass load"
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
# Both RTL lists without repeats, the memory model, every bound checker that
# exists and the codec's bus-functional models. The mux checker is required.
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
for file in rtl/gd_codec.f rtl/gd_lbist.f; do
  if [ ! -f "$root/$file" ]; then
    echo "FAIL lbist_system_build: $file missing"
    exit 1
  fi
  add_list "$file"
done
for file in rtl/gd_codec.v rtl/gd_lbist.v rtl/gd_chain_mux.v; do
  if [[ " ${sources[*]} " != *" $file "* ]]; then
    echo "FAIL lbist_system_build: $file missing"
    exit 1
  fi
done
add_list dv/sva/gd_sva.f
[ -f "$root/dv/sva/gd_lb_sva.f" ] && add_list dv/sva/gd_lb_sva.f
if [ -f "$root/dv/sva/gd_chain_mux_chk.sv" ]; then
  [[ " ${sources[*]} " != *" dv/sva/gd_chain_mux_chk.sv "* ]] && sources+=(dv/sva/gd_chain_mux_chk.sv)
else
  echo "FAIL lbist_system_build: dv/sva/gd_chain_mux_chk.sv missing"
  exit 1
fi
sources+=(dv/tb/gd_tb_apb.sv dv/tb/gd_tb_occ.sv dv/tb/gd_tb_chains.sv dv/tb/gd_tb_tester.sv
  dv/lbist/system/gd_lbist_sys_tb.sv)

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
      printf '%s: OPT_FAST = -O0\n%s: VK_PCH_I_FAST = -include Vgd_lbist_sys_tb__pch.h\n' "$object" "$object" >>"$rules"
    fi
  done
  MAKEFILES="$rules" make -C "$folder" -f Vgd_lbist_sys_tb.mk -j "$jobs"
}

# VECTORS
# One folder per case. A generator that gives no success line for its case fails
# every test that uses it.
codec_vectors() {
  local case=$1
  local folder="$build/codec/$case"
  rm -rf "$folder"
  mkdir -p "$folder"
  (cd "$root" && python3 dv/model/gd_gen.py "dv/tests/cases/$case.json" -o "$folder") \
    >"$folder.log" 2>&1
  grep -qE "^$case: [0-9]+ cycles, " "$folder.log" && ! grep -q "^$case: FAIL" "$folder.log"
}

lbist_vectors() {
  local case=$1
  local folder="$build/lbist"
  rm -rf "${folder:?}/$case"
  mkdir -p "$folder"
  (cd "$root" && python3 dv/model/lb_gen.py "dv/tests/cases/lbist/$case.json" -o "$folder") \
    >"$folder/$case.log" 2>&1
  grep -qE "^$case: [0-9]+ cycles, " "$folder/$case.log" && ! grep -q "^$case: FAIL" "$folder/$case.log"
}

declare -A generated
for test in "${tests[@]}"; do
  read -r name m codec lbist reset <<<"$test"
  if [ -z "${generated[codec_$codec]:-}" ]; then
    if codec_vectors "$codec"; then generated[codec_$codec]=ok; else generated[codec_$codec]=bad; fi
  fi
  if [ -z "${generated[lbist_$lbist]:-}" ]; then
    if [ ! -f "$root/dv/model/lb_gen.py" ]; then
      generated[lbist_$lbist]=missing
    elif lbist_vectors "$lbist"; then
      generated[lbist_$lbist]=ok
    else
      generated[lbist_$lbist]=bad
    fi
  fi
done

# BUILDS AND RUNS
run_build() {
  local m=$1
  local folder="$build/m$m"
  mkdir -p "$folder"
  if ! verilate "$folder/obj" --timing --assert -Wno-fatal --timescale 1ns/1ps \
    "${coverage_build[@]}" -GM="$m" --top-module gd_lbist_sys_tb \
    -Irtl/include -Idv/tb -Idv/lbist/system -y rtl -o tb "${sources[@]}" \
    >"$folder/build.log" 2>&1; then
    for test in "${tests[@]}"; do
      read -r name build_m _ <<<"$test"
      [ "$build_m" = "$m" ] && echo "FAIL $name: build failed, see $folder/build.log"
    done
    return
  fi
  for test in "${tests[@]}"; do
    read -r name build_m codec lbist reset <<<"$test"
    [ "$build_m" = "$m" ] || continue
    if [ "${generated[codec_$codec]}" != ok ]; then
      echo "FAIL $name: codec vectors of $codec failed, see $build/codec/$codec.log"
      continue
    fi
    if [ "${generated[lbist_$lbist]}" = missing ]; then
      echo "FAIL $name: dv/model/lb_gen.py missing"
      continue
    elif [ "${generated[lbist_$lbist]}" != ok ]; then
      echo "FAIL $name: controller vectors of $lbist failed, see $build/lbist/$lbist.log"
      continue
    fi
    timeout 900 "$folder/obj/tb" +codec="$build/codec/$codec" +lbist="$build/lbist/$lbist" \
      +reset="$reset" +name="$name" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      $(coverage_run "$name") >"$folder/$name.log" 2>&1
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
