#!/usr/bin/env bash
# Build and run the register unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/regs"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps -j 4 \
  -Irtl --top-module tb_regs -Mdir "${build}/obj" -o tb_regs \
  dv/unit/regs/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_reg_file.sv rtl/tic_core_ctrl.sv \
  dv/unit/regs/tb_regs.sv > "${build}/build.log" 2>&1

"${build}/obj/tb_regs" +seed="${seed}" | tee "${build}/run.log"
grep -q '^PASS$' "${build}/run.log"
