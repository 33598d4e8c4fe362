#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${BUILD:-$root/build/lbist_long}
name=pattern_wrap
case_file=dv/tests/cases/lbist/long/dir_m4_pattern_wrap.json
mkdir -p "$build"
build=$(cd "$build" && pwd)
started=$(date +%s)

report() {
  local seconds=$(($(date +%s) - started))
  printf '%s %s: %s (wall %d min %02d s)\n' "$1" "$name" "$2" $((seconds / 60)) $((seconds % 60))
  [ "$1" = PASS ]
  exit
}

# BUILD
# The reduced build without coverage, with the run.sh sources and options.
(cd "$root" && verilator --cc --exe --main --build -j 2 -Mdir "$build/m4" --timing --assert \
  -Wno-fatal -GM=4 --top-module tb_lbist -Irtl/include -o tb \
  -f rtl/gd_lbist.f dv/models/fakeram7_256x256.v -f dv/sva/gd_lb_sva.f -f dv/lbist/tb.f) \
  >"$build/build.log" 2>&1 || report FAIL "build failed, see $build/build.log"

# CASE
rm -rf "$build/cases"
(cd "$root" && python3 dv/model/lb_gen.py "$case_file" -o "$build/cases") >"$build/gen.log" 2>&1 ||
  report FAIL "model failed, see $build/gen.log"

# SIMULATION
log="$build/$name.log"
(cd "$build" && timeout 10800 "$build/m4/tb" +test=$name +name=$name +case="$build/cases/dir_m4_$name" \
  +verilator+rand+reset+2 +verilator+seed+1) >"$log" 2>&1
code=$?
line=$(grep -E "^(PASS|FAIL) $name(:|$)" "$log" | head -1)
if [ "$code" -eq 124 ]; then
  report FAIL "time-out after 3 hours, see $log"
elif [ -z "$line" ]; then
  report FAIL "no result line, exit code $code, see $log"
elif [ "${line%% *}" = PASS ] && grep -q '^ERROR' "$log"; then
  report FAIL "$(grep -m1 '^ERROR' "$log")"
elif [ "${line%% *}" = PASS ] && [ "$code" -ne 0 ]; then
  report FAIL "exit code $code, see $log"
elif [ "${line%% *}" = PASS ]; then
  report PASS "2^24 patterns"
fi
report FAIL "${line#*: }"
