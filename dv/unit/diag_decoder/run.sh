#!/usr/bin/env bash
set -u

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD:-$ROOT/build/diag}
UNIT=$ROOT/dv/unit/diag_decoder
SIM_TIMEOUT=600
status=0

# COVERAGE
# With COVERAGE_DATA set to a folder, each simulation writes its data there.
coverage_build=()
coverage_run() { :; }
if [ -n "${COVERAGE_DATA:-}" ]; then
  coverage_build=(--coverage-line --coverage-user)
  coverage_run() { echo "+verilator+coverage+file+$COVERAGE_DATA/unit_$1.dat"; }
fi

# RECORD DUMP
# With RECORDS set, each simulation also writes the records it saw to a file in the build folder.
records_run() { :; }
if [ -n "${RECORDS:-}" ]; then
  records_run() { echo "+records=$BUILD/$1.records"; }
fi

mkdir -p "$BUILD"
cd "$ROOT" || exit 1

fail() {
  echo "FAIL $1: $2"
  status=1
}

run_build() {
  local m=$1
  local name=diag_decoder_m$m
  local vectors=$BUILD/vectors_m$m
  local obj=$BUILD/obj_m$m
  local log=$BUILD/$name

  if ! python3 "$UNIT/gen_vectors.py" --m "$m" --out "$vectors" >"$log.gen.log" 2>&1; then
    fail "$name" "vector generation, see $log.gen.log"
    return
  fi
  cat "$log.gen.log"

  if ! verilator --binary --assert -j 4 -Wall -Wno-fatal -Irtl/include -GM="$m" "${coverage_build[@]}" \
    --top-module tb_gd_diag_decoder -Mdir "$obj" -o sim \
    rtl/gd_fifo.v rtl/gd_diag_decoder.v dv/sva/gd_fifo_chk.sv dv/sva/gd_diag_decoder_chk.sv \
    "$UNIT/tb_gd_diag_decoder.sv" >"$log.build.log" 2>&1; then
    fail "$name" "Verilator build, see $log.build.log"
    return
  fi

  timeout "$SIM_TIMEOUT" "$obj/sim" +vectors="$vectors" $(coverage_run "$name") $(records_run "$name") >"$log.sim.log" 2>&1
  local rc=$?
  grep -v '^- ' "$log.sim.log"
  if [ $rc -ne 0 ]; then
    fail "$name" "simulator exit code $rc"
  elif ! grep -q "^PASS $name\$" "$log.sim.log"; then
    grep -q "^FAIL $name" "$log.sim.log" || fail "$name" "no result line"
    status=1
  fi
}

run_build 4
run_build 9
exit $status
