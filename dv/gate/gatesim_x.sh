#!/usr/bin/env bash
# Usage: gatesim_x.sh <build> <netlist>
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$1
shift
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

mkdir -p "$build"
cd "$root"

dv/gate/netlist.sh "$1" "$build"

# Icarus leaves every net and flop at X until it is driven, which is the point of this run.
start=$(date +%s)
iverilog -g2012 -o "$build/tic_gate_x.vvp" -s tic_gate_x_tb dv/gate/tic_gate_x_tb.v \
  "$build/netlist.v" "$build/filters.v" dv/gate/fakeram7_256x256.v \
  -l "$cells/asap7sc7p5t_AO_RVT_TT_201020.v" -l "$cells/asap7sc7p5t_INVBUF_RVT_TT_201020.v" \
  -l "$cells/asap7sc7p5t_OA_RVT_TT_201020.v" -l "$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v" \
  -l "$cells/asap7sc7p5t_SIMPLE_RVT_TT_201020.v" -l "$cells/empty.v" > "$build/build.log" 2>&1
echo "build: $(( $(date +%s) - start )) s"

start=$(date +%s)
vvp -n "$build/tic_gate_x.vvp" | tee "$build/run.log"
echo "run: $(( $(date +%s) - start )) s"
grep -q "^PASS gatesim-x" "$build/run.log"
