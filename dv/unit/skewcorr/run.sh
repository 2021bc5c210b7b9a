#!/usr/bin/env bash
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
mkdir -p "$out"

if [[ $step == lint || $step == all ]]; then
  verilator --lint-only -Wall -Irtl dv/unit/skewcorr/lint.vlt "${rtl[@]}" --top-module tic_skewcorr
  slang -q -Irtl "${rtl[@]}" --top tic_skewcorr
  echo "lint clean"
fi

if [[ $step == build || $step == all ]]; then
  verilator --binary --timing --assert -j 0 -fno-inline -MAKEFLAGS "OPT_FAST=-O1" \
    -Irtl --top-module tb_skewcorr --Mdir "$out/obj" -o tb_skewcorr \
    "${rtl[@]}" dv/unit/skewcorr/tb_skewcorr.sv
fi

if [[ $step == sim || $step == all ]]; then
  "$out/obj/tb_skewcorr" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 |
    tee "$out/sim_$seed.log"
  grep -q "^PASS tb_skewcorr" "$out/sim_$seed.log"
fi
