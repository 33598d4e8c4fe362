#!/usr/bin/env bash
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
cd "$ROOT"

FLOW_HOME=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}
PYTHON=${PYTHON:-python3}
JOBS=${JOBS:-2}
BUILD=build/gls
CASE=m4_chains_7_8
LB_CASE=m4_masks_cadence_3
MB_CASE=r_repair_all_spares
NETLIST=$BUILD/gd_codec_netlist.v
LB_NETLIST=$BUILD/gd_lbist_netlist.v
MB_NETLIST=$BUILD/gd_mbist_netlist.v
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
LB_DESIGN_FILES=(dv/gls/gd_lbist_gls.v "$LB_NETLIST" dv/models/fakeram7_256x256.v)
MB_DESIGN_FILES=(dv/gls/gd_mbist_gls.v "$MB_NETLIST")

mkdir -p "$BUILD"
for file in "${CELLS[@]}"; do
  [ -f "$file" ] || { echo "gls: FAIL, cell model $file missing"; exit 1; }
done

status=0

# Prints the verdict line of one check and keeps a failure.
verdict() {
  local check=$1 ok=$2 detail=$3 started=$4
  local took="$((SECONDS - started)) s"
  if [ "$ok" = 1 ]; then
    echo "gls $check: PASS${detail:+, $detail} ($took)"
  else
    echo "gls $check: FAIL, $detail ($took)"
    status=1
  fi
}

stale() {
  [ ! -f "$1" ] || [ -n "$(find "${@:2}" -newer "$1" -print -quit)" ]
}

# SYNTHESIS
# Only a file of the top's list, an include or the flow configuration makes the netlist stale.
# The flow of this release writes no 1_synth.v. Its 1_synth.odb is read from 1_2_yosys.v
# unchanged, so that file is the netlist. The top is renamed for the wrapper that carries the
# parameters. Arguments after the first five are passed to the flow.
synthesize() {
  local top=$1 work=$2 netlist=$3 nickname=$4 target=$5
  shift 5
  local log=$work.log
  local flow_netlist=$work/results/asap7/$nickname/base/1_2_yosys.v
  local flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" WORK_HOME="$ROOT/$work"
    GD_TOP="$top" NUM_CORES="$JOBS" "$@")
  local sources
  mapfile -t sources < <(grep -E '^[^+#-].*\.v$' "rtl/$top.f")
  stale "$netlist" "rtl/$top.f" "${sources[@]}" rtl/include syn/config.mk syn/constraint.sdc || return 0
  [ "$target" = yosys ] && target=$ROOT/$flow_netlist
  local started=$SECONDS
  echo "gls: synthesizing $top as $nickname, log in $log"
  if ! { TMPDIR=/tmp "${flow[@]}" clean_synth && TMPDIR=/tmp "${flow[@]}" "$target"; } > "$log" 2>&1; then
    tail -n 20 "$log"
    echo "gls: synthesis of $top did not finish"
    return 1
  fi
  # Slang gives a black box every parameter it saw, the included localparams too, and the
  # simulators refuse to override a localparam, so the storage keeps only ADDR_W.
  sed -e "s/^module $top(/module ${top}_netlist(/" \
    -e '/^  gd_mb_array #($/,/^  )/{/^    \.ADDR_W(/!{/^    \./d};s/^\(    \.ADDR_W(.*)\),$/\1/}' \
    "$flow_netlist" > "$netlist.tmp"
  if ! grep -q "^module ${top}_netlist(" "$netlist.tmp"; then
    echo "gls: no $top module in $flow_netlist"
    return 1
  fi
  mv "$netlist.tmp" "$netlist"
  echo "gls: $top synthesized in $((SECONDS - started)) s"
}

# VERILATOR BUILD
# The PDK flops are replaced by edge-triggered models, because Verilator races their UDPs.
# The flattened netlist compiles in minutes only without C++ optimization. A build that
# fails leaves no binary, so a stale one is never run.
verilate() {
  local top=$1 folder=$2 netlist=$3 bench=$4
  shift 4
  stale "$folder/tb" "$netlist" "$bench" dv/gls dv/tb/gd_tb_apb.sv dv/models rtl/include || return 0
  rm -f "$folder/tb"
  verilator --binary --timing --assert -Wno-fatal -Wno-SPECIFYIGN --timescale 1ns/1ps \
    -j "$JOBS" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --top-module "$top" \
    -Mdir "$folder" -o tb "$@" "${LOGIC_CELLS[@]}" dv/gls/gd_gls_seq_cells.v \
    > "$folder.log" 2>&1
  [ -x "$folder/tb" ]
}

# Verilator run, which passes only with its PASS line and no error line
simulate() {
  local check=$1 name=$2 started=$3
  shift 3
  local log=$BUILD/$name.log
  timeout 1800 "$@" +verilator+rand+reset+2 +verilator+seed+1 > "$log" 2>&1
  local code=$?
  if [ $code -eq 0 ] && grep -qx "PASS $name" "$log" && ! grep -qE '^(FAIL|%Error|ERROR)' "$log"; then
    verdict "$check" 1 "" "$started"
  else
    verdict "$check" 0 "exit $code, see $log" "$started"
    grep -m 8 -E '^(FAIL|%Error|ERROR)' "$log"
  fi
}

# START FROM X ON ICARUS
# The PDK flops stay here, because their UDPs turn an X on D into an X on Q.
xstart() {
  local check=$1 top=$2 tag=$3
  shift 3
  local started=$SECONDS
  local log=$BUILD/$tag.log
  if ! iverilog -o "$BUILD/$tag.vvp" -s "$top" "$@" "${CELLS[@]}" > "$BUILD/${tag}_build.log" 2>&1; then
    verdict "$check" 0 "Icarus build failed, see $BUILD/${tag}_build.log" "$started"
    return
  fi
  timeout 1800 vvp -n "$BUILD/$tag.vvp" > "$log" 2>&1
  local code=$?
  local summary
  summary=$(grep -E "^(PASS|FAIL) $tag: [0-9]+ (outputs|misses)" "$log" | tail -n 1)
  if [ $code -eq 0 ] && [[ $summary == PASS* ]] && ! grep -q '^FAIL' "$log"; then
    verdict "$check" 1 "${summary#PASS "$tag": }" "$started"
  else
    verdict "$check" 0 "exit $code, see $log" "$started"
    grep -m 12 '^FAIL' "$log"
  fi
}

# CODEC
codec_ok=1
synthesize gd_codec "$BUILD/flow" "$NETLIST" gd_codec_m4 synth GD_M=4 || codec_ok=0

# Vector test on Verilator. The cover module binds into RTL internals, so it is dropped.
check="gd_codec vector test $CASE"
started=$SECONDS
grep -v 'gd_tb_cover\.sv' dv/tb/tb.f > "$BUILD/tb.f"
if [ $codec_ok = 0 ]; then
  verdict "$check" 0 "no gd_codec netlist" "$started"
elif ! verilate tb_top "$BUILD/vtb" "$NETLIST" dv/tb -GM=4 "${DESIGN_FILES[@]}" -f "$BUILD/tb.f"; then
  verdict "$check" 0 "Verilator build failed, see $BUILD/vtb.log" "$started"
  grep -m 3 '^%Error' "$BUILD/vtb.log"
elif ! "$PYTHON" dv/model/gd_gen.py "dv/tests/cases/$CASE.json" -o "$BUILD/$CASE" \
  > "$BUILD/$CASE.gen.log" 2>&1; then
  verdict "$check" 0 "vector generation failed, see $BUILD/$CASE.gen.log" "$started"
else
  simulate "$check" "$CASE" "$started" "$BUILD/vtb/tb" "+vectors=$BUILD/$CASE" "+name=$CASE"
fi

if [ $codec_ok = 0 ]; then
  verdict "gd_codec start from X" 0 "no gd_codec netlist" "$SECONDS"
else
  xstart "gd_codec start from X" gd_gls_xstart_tb gls_xstart dv/gls/gd_gls_xstart_tb.v "${DESIGN_FILES[@]}"
fi

# LOGIC BIST CONTROLLER
# The controller testbench runs the model's case with the netlist in place of the RTL.
# The bound checkers read RTL internals, so dv/sva is not compiled.
lb_ok=1
synthesize gd_lbist "$BUILD/lbist_flow" "$LB_NETLIST" gd_lbist_m4 synth GD_M=4 || lb_ok=0

check="gd_lbist case $LB_CASE"
started=$SECONDS
if [ $lb_ok = 0 ]; then
  verdict "$check" 0 "no gd_lbist netlist" "$started"
elif ! verilate tb_lbist "$BUILD/lb_vtb" "$LB_NETLIST" dv/lbist -GM=4 "${LB_DESIGN_FILES[@]}" \
  -f dv/lbist/tb.f; then
  verdict "$check" 0 "Verilator build failed, see $BUILD/lb_vtb.log" "$started"
  grep -m 3 '^%Error' "$BUILD/lb_vtb.log"
elif ! "$PYTHON" dv/model/lb_gen.py "dv/tests/cases/lbist/$LB_CASE.json" -o "$BUILD/lbist_cases" \
  > "$BUILD/$LB_CASE.gen.log" 2>&1; then
  verdict "$check" 0 "model run failed, see $BUILD/$LB_CASE.gen.log" "$started"
else
  simulate "$check" "$LB_CASE" "$started" "$BUILD/lb_vtb/tb" +test=case "+name=$LB_CASE" \
    "+case=$BUILD/lbist_cases/$LB_CASE"
fi

if [ $lb_ok = 0 ]; then
  verdict "gd_lbist start from X" 0 "no gd_lbist netlist" "$SECONDS"
else
  xstart "gd_lbist start from X" gd_gls_lb_xstart_tb gls_lb_xstart dv/gls/gd_gls_lb_xstart_tb.v \
    "${LB_DESIGN_FILES[@]}"
fi

# MEMORY BIST AND REPAIR ENGINE
# The reduced build's flop array is left a black box, and the testbench's storage models take
# its place, so the faults are injected as at the full build. OpenROAD has no view of the box
# and cannot load the netlist, so the flow stops at the Yosys netlist.
mb_ok=1
synthesize gd_mbist "$BUILD/mbist_flow" "$MB_NETLIST" gd_mbist_n2_a5 yosys GD_NMEM=2 GD_ADDR_W=5 \
  SYNTH_BLACKBOXES=gd_mb_array || mb_ok=0
if [ $mb_ok = 1 ] && [ "$(grep -c '^  gd_mb_array #($' "$MB_NETLIST")" != 2 ]; then
  echo "gls: $MB_NETLIST does not hold the two storage black boxes"
  mb_ok=0
fi

# The memory BIST testbench runs the model's repair case on the netlist. Its cover points
# read only the testbench, and the bound checkers, which read RTL internals, are not compiled.
check="gd_mbist case $MB_CASE"
started=$SECONDS
rm -rf "$BUILD/mbist_cases/$MB_CASE"
if [ $mb_ok = 0 ]; then
  verdict "$check" 0 "no gd_mbist netlist" "$started"
elif ! verilate tb_mbist "$BUILD/mb_vtb" "$MB_NETLIST" dv/mbist -GNMEM=2 -GADDR_W=5 \
  "${MB_DESIGN_FILES[@]}" -f dv/mbist/tb.f; then
  verdict "$check" 0 "Verilator build failed, see $BUILD/mb_vtb.log" "$started"
  grep -m 3 '^%Error' "$BUILD/mb_vtb.log"
elif ! "$PYTHON" dv/model/mb_gen.py "dv/tests/cases/mbist/$MB_CASE.json" -o "$BUILD/mbist_cases" \
  > "$BUILD/$MB_CASE.gen.log" 2>&1; then
  verdict "$check" 0 "model run failed, see $BUILD/$MB_CASE.gen.log" "$started"
else
  simulate "$check" "$MB_CASE" "$started" "$BUILD/mb_vtb/tb" +test=case "+name=$MB_CASE" \
    "+case=$BUILD/mbist_cases/$MB_CASE"
fi

if [ $mb_ok = 0 ]; then
  verdict "gd_mbist start from X" 0 "no gd_mbist netlist" "$SECONDS"
else
  xstart "gd_mbist start from X" gd_gls_mb_xstart_tb gls_mb_xstart dv/gls/gd_gls_mb_xstart_tb.v \
    "${MB_DESIGN_FILES[@]}" dv/gls/gd_mbist_gls_storage.v
fi

exit $status
