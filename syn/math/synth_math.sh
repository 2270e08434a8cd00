#!/bin/sh
# usage: syn/math/synth_math.sh [work folder], with FLOW_HOME set to the OpenROAD flow
set -e
repo=$(cd "$(dirname "$0")/../.." && pwd)
work=${1:-$repo/build/synth-math}
mkdir -p "$work"
export TMPDIR=/tmp
for design in mxu_lane mxu_combine; do
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/math/config.mk" REPO_ROOT="$repo" \
    DESIGN_NAME=$design WORK_HOME="$work" synth > "$work/$design.synth.log" 2>&1 \
    || { tail -20 "$work/$design.synth.log"; exit 1; }
  libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/math/config.mk" REPO_ROOT="$repo" \
    DESIGN_NAME=$design WORK_HOME="$work" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  if [ $design = mxu_lane ]; then
    stages="L1 l1_* L2 l2_* L3 l3_* L4 {sum_o* valid_o*}"
  else
    stages="P1 u_align.p1_* P2 {u_align.prep_o* u_align.valid_o*} A u_accum.* F u_round.*"
  fi
  STAGES="$stages" LIB_FILES="$libs" NETLIST="$work/results/asap7/math_$design/base/1_2_yosys.v" \
    DESIGN_NAME=$design SDC_FILE="$repo/syn/math/math.sdc" \
    sta -no_init -exit "$repo/syn/math/report.tcl" > "$work/$design.timing.txt" 2>&1
  grep -i "^worst path\|^Startpoint\|^Endpoint\|^stage\|^wns" "$work/$design.timing.txt" || true
  sed -n 's/^ *\([0-9]*\) .* cells$/cells \1/p; s/^ *Chip area for module .*: \(.*\)/area \1 um^2/p' \
    "$work/reports/asap7/math_$design/base/synth_stat.txt"
done
