#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD:-$ROOT/build/unit_mb_bira}
UNIT=$ROOT/dv/unit/mb_bira
SEED=${SEED:-1}
SIM_TIMEOUT=600
SIZES="11 5"
status=0

# COVERAGE
# With COVERAGE_DATA set to a folder, each simulation writes its data there.
coverage_build=()
coverage_run() { :; }
if [ -n "${COVERAGE_DATA:-}" ]; then
  coverage_build=(--coverage-line --coverage-user)
  coverage_run() { echo "+verilator+coverage+file+$COVERAGE_DATA/unit_$1.dat"; }
fi

mkdir -p "$BUILD"
cd "$ROOT" || exit 1

fail() {
  echo "FAIL $1: $2"
  status=1
}

if [ ! -f rtl/gd_mb_bira.v ]; then
  for size in $SIZES; do fail "mb_bira_addr$size" "rtl/gd_mb_bira.v missing"; done
  exit 1
fi
checker=()
[ -f dv/sva/gd_mb_bira_chk.sv ] && checker=(dv/sva/gd_mb_bira_chk.sv)

# BUILD REUSE
# Verilator is given relative paths, so that another copy of the tree generates
# the same C++. A folder built with other options is cleared, an empty one is
# seeded from the same build in GD_REUSE_ROOT, and files whose text did not
# change keep their old times, so make recompiles only what a source edit reached.
verilate() {
  local folder=$1
  shift
  local flags="$* MAKEFLAGS=${MAKEFLAGS:-}"
  local reuse="${GD_REUSE_ROOT:-}/${folder#"$ROOT"/}"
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
  verilator --cc --exe --main -Mdir "$folder" "$@" || return 1
  echo "$flags" >"$folder/flags.txt"
  for before in "$folder.before"/*; do
    [ -e "$before" ] || continue
    if cmp -s "$before" "$folder/${before##*/}"; then
      touch -r "$before" "$folder/${before##*/}"
    fi
  done
  rm -rf "$folder.before"
  make -C "$folder" -f Vtb_gd_mb_bira.mk -j 2
}

# STREAMS
# Streams of an unchanged generator and model are copied from the same folder
# in GD_REUSE_ROOT. Both generators run while the testbenches are built one
# after the other.
stream_stamp() {
  local file
  echo "addr$1 seed $SEED"
  for file in "$UNIT/gen_streams.py" dv/model/*.py; do
    echo "${file##*/}"
    cat "$file"
  done | sha1sum
}

generate() {
  local size=$1
  local folder=$BUILD/addr$size
  local reuse="${GD_REUSE_ROOT:-}/${folder#"$ROOT"/}"
  local stamp
  stamp=$(stream_stamp "$size")
  rm -f "$folder/stamp.txt"
  if [ -n "${GD_REUSE_ROOT:-}" ] && [ "$(cat "$reuse/stamp.txt" 2>/dev/null)" = "$stamp" ]; then
    cp -p "$reuse/count" "$reuse/cycles.txt" "$reuse/streams.txt" "$folder"/ || return 1
    cat "$reuse/gen.log"
  else
    python3 "$UNIT/gen_streams.py" --addr-w "$size" --seed "$SEED" --out "$folder" || return 1
  fi
  echo "$stamp" >"$folder/stamp.txt"
}

for size in $SIZES; do
  mkdir -p "$BUILD/addr$size"
  generate "$size" >"$BUILD/addr$size/gen.log" 2>&1 &
  echo $! >"$BUILD/addr$size/gen.pid"
done

# BUILDS
build_size() {
  local size=$1
  verilate "$BUILD/addr$size/obj" --timing --assert -j 2 -Wall -Wno-fatal -Irtl/include -y rtl \
    -GADDR_W="$size" "${coverage_build[@]}" --top-module tb_gd_mb_bira -o sim rtl/gd_mb_bira.v \
    "${checker[@]}" "${UNIT#"$ROOT"/}/tb_gd_mb_bira.sv" >"$BUILD/addr$size/build.log" 2>&1
  echo $? >"$BUILD/addr$size/build.rc"
}

# RUNS
run_size() {
  local size=$1
  local name=mb_bira_addr$size
  local folder=$BUILD/addr$size
  wait "$(cat "$folder/gen.pid")"
  local generated=$?
  cat "$folder/gen.log"
  if [ $generated -ne 0 ]; then
    echo "FAIL $name: stream generation, see $folder/gen.log"
    return
  fi
  if [ "$(cat "$folder/build.rc")" != 0 ]; then
    echo "FAIL $name: Verilator build, see $folder/build.log"
    return
  fi
  timeout "$SIM_TIMEOUT" "$folder/obj/sim" +streams="$folder/cycles.txt" +count="$(cat "$folder/count")" \
    $(coverage_run "$name") >"$folder/sim.log" 2>&1
  local rc=$?
  grep -v '^- ' "$folder/sim.log"
  if [ $rc -eq 124 ]; then
    echo "FAIL $name: simulation time-out after $SIM_TIMEOUT s"
  elif [ $rc -ne 0 ]; then
    echo "FAIL $name: simulator exit code $rc"
  elif ! grep -q "^PASS $name\$" "$folder/sim.log"; then
    grep -q "^FAIL $name" "$folder/sim.log" || echo "FAIL $name: no result line"
  fi
}

# With GD_FAIL_FAST=1 each size is built just before its run, and the sizes
# after the first failure are neither built nor run.
ran=()
if [ "${GD_FAIL_FAST:-}" = 1 ]; then
  for size in $SIZES; do
    build_size "$size"
    run_size "$size" >"$BUILD/addr$size.out"
    ran+=("$size")
    grep -q '^FAIL' "$BUILD/addr$size.out" && break
  done
else
  for size in $SIZES; do
    build_size "$size"
  done
  for size in $SIZES; do
    run_size "$size" >"$BUILD/addr$size.out"
    ran+=("$size")
  done
fi

for size in "${ran[@]}"; do
  cat "$BUILD/addr$size.out"
  grep -q '^FAIL' "$BUILD/addr$size.out" && status=1
done
wait
exit $status
