#!/usr/bin/env bash
# Build and run the register unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/regs"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

unit_build "${build}" tb_regs \
  -Wno-fatal \
  --timescale 1ns/1ps \
  -Irtl \
  dv/unit/regs/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv rtl/tic_reg_file.sv \
  rtl/tic_core_ctrl.sv \
  dv/unit/regs/tb_regs.sv

if unit_step run; then
  unit_sim "${build}" tb_regs "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
