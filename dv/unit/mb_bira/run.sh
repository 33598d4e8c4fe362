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

# STREAMS
# Both generators run while the testbenches are built one after the other.
for size in $SIZES; do
  mkdir -p "$BUILD/addr$size"
  python3 "$UNIT/gen_streams.py" --addr-w "$size" --seed "$SEED" --out "$BUILD/addr$size" \
    >"$BUILD/addr$size/gen.log" 2>&1 &
  echo $! >"$BUILD/addr$size/gen.pid"
done

# BUILDS
for size in $SIZES; do
  verilator --binary --assert -j 2 -Wall -Wno-fatal -Irtl/include -y rtl -GADDR_W="$size" \
    "${coverage_build[@]}" --top-module tb_gd_mb_bira -Mdir "$BUILD/addr$size/obj" -o sim \
    rtl/gd_mb_bira.v "${checker[@]}" "$UNIT/tb_gd_mb_bira.sv" >"$BUILD/addr$size/build.log" 2>&1
  echo $? >"$BUILD/addr$size/build.rc"
done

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

for size in $SIZES; do
  run_size "$size" >"$BUILD/addr$size.out"
done
for size in $SIZES; do
  cat "$BUILD/addr$size.out"
  grep -q '^FAIL' "$BUILD/addr$size.out" && status=1
done
exit $status
