#!/usr/bin/env bash
# Build and run the tic_qual unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/top/unit/qual"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

# Loops left rolled keep the testbench's initial block, with its tasks inlined at every call,
# to a third of the C++.
unit_build "${build}" tb_qual \
  --unroll-count 4 \
  --timescale 1ns/1ps \
  -Irtl \
  rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_batch_window.sv \
  rtl/tic_lane_fold.sv rtl/tic_qual_flags.sv rtl/tic_qual_power.sv rtl/tic_qual_spread.sv \
  rtl/tic_qual_reject.sv \
  rtl/tic_qual.sv dv/unit/qual/tb_qual.sv

if unit_step run; then
  unit_sim "${build}" tb_qual "${seed}"
  grep -q " 0 failed$" "$(unit_log "${build}")"
fi
