#!/usr/bin/env bash
# Build and run the tic_lms unit testbench on the real tic_div. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/lms"
seed="${1:-1}"
rtl=(rtl/tic_pkg.sv rtl/tic_div.sv rtl/tic_lms_step.sv rtl/tic_lms.sv)

cd "${root}"
source dv/unit/verilator.sh

if unit_step lint; then
  verilator --lint-only -Wall -Irtl syn/verilator_waivers.vlt dv/unit/lms/lint.vlt \
    rtl/tic_pkg.sv rtl/tic_lms_step.sv rtl/tic_lms.sv --top-module tic_lms
  slang -q -Irtl rtl/tic_pkg.sv rtl/tic_lms_step.sv rtl/tic_lms.sv --top tic_lms \
    -Wunassigned-variable -Wundriven-net -Werror
fi

unit_build "${build}" tb_lms \
  -Wno-fatal \
  -Irtl \
  dv/unit/lms/lint.vlt \
  "${rtl[@]}" \
  dv/unit/lms/tb_lms.sv

if unit_step run; then
  unit_sim "${build}" tb_lms "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
