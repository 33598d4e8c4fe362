#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD:-$root/build/fe_dec_tb}
seed=${SEED:-1}
status=0

# COVERAGE
# With COVERAGE_DATA set to a folder, each simulation writes its data there.
coverage_build=()
coverage_run() { :; }
if [ -n "${COVERAGE_DATA:-}" ]; then
  coverage_build=(--coverage-line --coverage-user)
  coverage_run() { echo "+verilator+coverage+file+$COVERAGE_DATA/unit_$1.dat"; }
fi

mkdir -p "$build"

# WIRING
# The testbench carries its own copy of the two instances; it must match the top.
if ! python3 - "$root/rtl/gd_codec.v" "$here/gd_fe_dec_tb.sv" <<'EOF'; then
import re, sys
def block(path):
    text = open(path).read()
    match = re.search(r"// STREAM FRONT END\n(.*?)\n\s*\);\s*\n\s*// INDEX DECODER\n(.*?\n\s*\);)", text, re.S)
    return None if match is None else re.sub(r"\s+", " ", match.group(0))
top, bench = block(sys.argv[1]), block(sys.argv[2])
sys.exit(0 if top is not None and top == bench else 1)
EOF
  echo "FAIL fe_dec_wiring: instances differ from rtl/gd_codec.v"
  status=1
fi

# SOURCES
# Every existing file of the RTL list but the top, so that submodules of the two
# units are found; rtl/ is also searched for modules not listed yet.
sources=()
for file in gd_stream_fe.v gd_index_dec.v; do
  if [ ! -f "$root/rtl/$file" ]; then
    echo "FAIL fe_dec_build: rtl/$file missing"
    exit 1
  fi
done
while read -r file; do
  case $file in
    +* | "" | rtl/gd_codec.v) ;;
    *) [ -f "$root/$file" ] && sources+=("$file") ;;
  esac
done <"$root/rtl/gd_codec.f"
for file in gd_stream_fe_chk.sv gd_index_dec_chk.sv gd_index_payload_chk.sv; do
  if [ ! -f "$root/dv/sva/$file" ]; then
    echo "FAIL fe_dec_build: dv/sva/$file missing"
    exit 1
  fi
  sources+=("dv/sva/$file")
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
  make -C "$folder" -f Vgd_fe_dec_tb.mk -j "$(nproc)"
}

# VECTORS AND BUILDS
run_build() {
  local m=$1
  local folder="$build/m$m"
  mkdir -p "$folder"
  if ! python3 "$here/fe_dec_gen.py" "$m" "$folder/vectors" "$seed" >"$folder/gen.log" 2>&1; then
    echo "FAIL fe_dec_m$m: vector generator failed, see $folder/gen.log"
    return
  fi
  if ! verilate "$folder/obj" --timing --assert -Wno-fatal "${coverage_build[@]}" \
    -GM="$m" --top-module gd_fe_dec_tb -Irtl/include -y rtl -o tb \
    "${sources[@]}" dv/unit/fe_dec/gd_fe_dec_tb.sv >"$folder/build.log" 2>&1; then
    echo "FAIL fe_dec_m$m: build failed, see $folder/build.log"
    return
  fi
  timeout 600 "$folder/obj/tb" +vectors="$folder/vectors" +seed="$seed" +build="m$m" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" $(coverage_run "fe_dec_m$m") \
    >"$folder/sim.log" 2>&1
  local code=$?
  grep -E '^(PASS|FAIL) ' "$folder/sim.log"
  local lines
  lines=$(grep -cE '^(PASS|FAIL) ' "$folder/sim.log")
  if [ "$code" -eq 124 ]; then
    echo "FAIL fe_dec_m$m: simulation time-out"
  elif [ "$code" -ne 0 ] || [ "$lines" -ne 8 ]; then
    echo "FAIL fe_dec_m$m: simulation ended with code $code, see $folder/sim.log"
  fi
}

run_build 9 >"$build/m9.out" &
run_build 4 >"$build/m4.out" &
wait
cat "$build/m9.out" "$build/m4.out"
if grep -q '^FAIL' "$build/m9.out" "$build/m4.out"; then
  status=1
fi
exit $status
