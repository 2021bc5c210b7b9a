#!/usr/bin/env bash
# Build and run the tic_lms unit testbench on the real tic_div. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/lms"
seed="${1:-1}"
rtl=(rtl/tic_pkg.sv rtl/tic_div.sv rtl/tic_lms_step.sv rtl/tic_lms.sv)

mkdir -p "${build}"
cd "${root}"

verilator --lint-only -Wall -Irtl syn/verilator_waivers.vlt dv/unit/lms/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_lms_step.sv rtl/tic_lms.sv --top-module tic_lms
slang -q -Irtl rtl/tic_pkg.sv rtl/tic_lms_step.sv rtl/tic_lms.sv --top tic_lms \
  -Wunassigned-variable -Wundriven-net -Werror

verilator --binary --timing --assert -Wno-fatal -j 0 \
  -Irtl --top-module tb_lms -Mdir "${build}/obj" -o tb_lms \
  dv/unit/lms/lint.vlt \
  "${rtl[@]}" dv/unit/lms/tb_lms.sv > "${build}/build.log" 2>&1

"${build}/obj/tb_lms" +seed="${seed}" | tee "${build}/run.log"
grep -q '^PASS$' "${build}/run.log"
