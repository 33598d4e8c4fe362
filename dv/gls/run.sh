#!/usr/bin/env bash
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
cd "$ROOT"

FLOW_HOME=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}
PYTHON=${PYTHON:-python3}
JOBS=${JOBS:-$(nproc)}
BUILD=build/gls
CASE=m4_chains_7_8
NETLIST=$BUILD/gd_codec_netlist.v
FLOW_NETLIST=$BUILD/flow/results/asap7/gd_codec_m4/base/1_2_yosys.v
CELL_DIR=$FLOW_HOME/platforms/asap7/verilog/stdcell
LOGIC_CELLS=(
  "$CELL_DIR/asap7sc7p5t_AO_RVT_TT_201020.v"
  "$CELL_DIR/asap7sc7p5t_INVBUF_RVT_TT_201020.v"
  "$CELL_DIR/asap7sc7p5t_OA_RVT_TT_201020.v"
  "$CELL_DIR/asap7sc7p5t_SIMPLE_RVT_TT_201020.v"
)
FLOP_CELLS=$CELL_DIR/asap7sc7p5t_SEQ_RVT_TT_220101.v
CELLS=("${LOGIC_CELLS[@]}" "$FLOP_CELLS")
DESIGN_FILES=(dv/gls/gd_codec_gls.v "$NETLIST" dv/models/fakeram7_256x256.v)

mkdir -p "$BUILD"
for file in "${CELLS[@]}"; do
  [ -f "$file" ] || { echo "gls: FAIL, cell model $file missing"; exit 1; }
done

# SYNTHESIS AT M = 4
# The flow of this release writes no 1_synth.v. Its 1_synth.odb is read from 1_2_yosys.v
# unchanged, so that file is the netlist. The top is renamed for the wrapper that carries M.
stale() {
  [ ! -f "$1" ] || [ -n "$(find "${@:2}" -newer "$1" -print -quit)" ]
}

if stale "$NETLIST" rtl syn/config.mk syn/constraint.sdc; then
  echo "gls: synthesizing M = 4, log in $BUILD/synth.log"
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" WORK_HOME="$ROOT/$BUILD/flow" GD_M=4)
  if ! { TMPDIR=/tmp "${flow[@]}" clean_synth && TMPDIR=/tmp "${flow[@]}" synth; } \
    > "$BUILD/synth.log" 2>&1; then
    tail -n 20 "$BUILD/synth.log"
    echo "gls: FAIL, synthesis did not finish"
    exit 1
  fi
  sed 's/^module gd_codec(/module gd_codec_netlist(/' "$FLOW_NETLIST" > "$NETLIST.tmp"
  if ! grep -q '^module gd_codec_netlist(' "$NETLIST.tmp"; then
    echo "gls: FAIL, no gd_codec module in $FLOW_NETLIST"
    exit 1
  fi
  mv "$NETLIST.tmp" "$NETLIST"
fi

status=0

# VECTOR TEST ON VERILATOR
# The PDK flops are replaced by edge-triggered models, because Verilator races their UDPs.
# The flattened netlist compiles in minutes only without C++ optimization. The cover module
# binds into RTL internals, so it is dropped from the testbench list.
vector_log=$BUILD/$CASE.log
grep -v 'gd_tb_cover\.sv' dv/tb/tb.f > "$BUILD/tb.f"
if stale "$BUILD/vtb/tb" "$NETLIST" dv/gls dv/tb dv/models; then
  verilator --binary --timing --assert -Wno-fatal -Wno-SPECIFYIGN --timescale 1ns/1ps \
    -j "$JOBS" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" -GM=4 --top-module tb_top \
    -Mdir "$BUILD/vtb" -o tb "${DESIGN_FILES[@]}" "${LOGIC_CELLS[@]}" dv/gls/gd_gls_seq_cells.v \
    -f "$BUILD/tb.f" > "$BUILD/vtb_build.log" 2>&1
fi
if [ ! -x "$BUILD/vtb/tb" ] || [ -n "$(find "$NETLIST" dv/gls dv/tb dv/models -newer "$BUILD/vtb/tb" -print -quit)" ]; then
  echo "gls vector test $CASE: FAIL, Verilator build failed, see $BUILD/vtb_build.log"
  grep -m 3 '^%Error' "$BUILD/vtb_build.log"
  status=1
elif ! "$PYTHON" dv/model/gd_gen.py "dv/tests/cases/$CASE.json" -o "$BUILD/$CASE" \
  > "$BUILD/$CASE.gen.log" 2>&1; then
  echo "gls vector test $CASE: FAIL, vector generation failed, see $BUILD/$CASE.gen.log"
  status=1
else
  timeout 1800 "$BUILD/vtb/tb" "+vectors=$BUILD/$CASE" "+name=$CASE" \
    +verilator+rand+reset+2 +verilator+seed+1 > "$vector_log" 2>&1
  code=$?
  if [ $code -eq 0 ] && grep -qx "PASS $CASE" "$vector_log" &&
    ! grep -qE '^(FAIL|%Error|ERROR)' "$vector_log"; then
    echo "gls vector test $CASE: PASS"
  else
    echo "gls vector test $CASE: FAIL (exit $code), see $vector_log"
    grep -m 8 -E '^(FAIL|%Error|ERROR)' "$vector_log"
    status=1
  fi
fi

# START FROM X ON ICARUS
xstart_log=$BUILD/xstart.log
# The PDK flops stay here, because their UDPs turn an X on D into an X on Q.
if ! iverilog -o "$BUILD/xstart.vvp" -s gd_gls_xstart_tb dv/gls/gd_gls_xstart_tb.v \
  "${DESIGN_FILES[@]}" "${CELLS[@]}" > "$BUILD/xstart_build.log" 2>&1; then
  echo "gls start from X: FAIL, Icarus build failed, see $BUILD/xstart_build.log"
  status=1
else
  timeout 1800 vvp -n "$BUILD/xstart.vvp" > "$xstart_log" 2>&1
  code=$?
  summary=$(grep -E '^(PASS|FAIL) gls_xstart: [0-9]+ (outputs|misses)' "$xstart_log" | tail -n 1)
  if [ $code -eq 0 ] && [[ $summary == PASS* ]] && ! grep -q '^FAIL' "$xstart_log"; then
    echo "gls start from X: PASS, ${summary#PASS gls_xstart: }"
  else
    echo "gls start from X: FAIL (exit $code), see $xstart_log"
    grep -m 12 '^FAIL' "$xstart_log"
    status=1
  fi
fi

exit $status
