#!/usr/bin/env bash
# Build and run the tic_skewcorr unit testbench. Usage: run.sh [lint|build|sim|all] [seed]
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${SKEWCORR_BUILD:-$root/build/skewcorr}
step=${1:-all}
seed=${2:-1}

rtl=(
  rtl/tic_pkg.sv
  rtl/tic_filter_pkg.sv
  rtl/tic_skew_pkg.sv
  rtl/tic_skew_tree.sv
  rtl/tic_skew_filter.sv
  rtl/tic_skew_stage.sv
  rtl/tic_skew_line.sv
  rtl/tic_skew_window.sv
  rtl/tic_skewcorr.sv
)

cd "$root"
source dv/unit/verilator.sh
case $step in
  lint) UNIT_STEPS=lint ;;
  build) UNIT_STEPS=build ;;
  sim) UNIT_STEPS=run ;;
esac

if unit_step lint; then
  verilator --lint-only -Wall -Irtl dv/unit/skewcorr/lint.vlt "${rtl[@]}" --top-module tic_skewcorr
  slang -q -Irtl "${rtl[@]}" --top tic_skewcorr
  echo "lint clean"
fi

# Loops are left rolled. The C++ is compiled as one file like the other units, which takes 79 s
# of CPU time against 98 s in parallel pieces.
unit_build "$out" tb_skewcorr \
  -fno-inline \
  --unroll-count 4 \
  -Irtl \
  "${rtl[@]}" \
  dv/unit/skewcorr/tb_skewcorr.sv

if unit_step run; then
  unit_sim "$out" tb_skewcorr "$seed" +seed="$seed"
  grep -q "^PASS tb_skewcorr" "$(unit_log "$out")"
fi
