#!/usr/bin/env bash
# Build and run the tic_coef unit testbench. Usage: run.sh [seed]
# Runs twice, with the package read-only window and with a raised one (60 clocks)
# so that the delayed bank write is exercised whatever SKEWCORR_LATENCY is.
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
seed="${1:-1}"
cd "${root}"

run_variant() {
  local name="$1"
  shift
  local build="${root}/build/coef/${name}"
  mkdir -p "${build}"
  verilator --binary --timing --assert -Wno-fatal \
    -Irtl --top-module tb_coef -Mdir "${build}/obj" -o tb_coef "$@" \
    dv/unit/coef/lint.vlt \
    rtl/tic_pkg.sv rtl/tic_coef_builder.sv rtl/tic_coef.sv dv/unit/coef/tb_coef.sv \
    > "${build}/build.log" 2>&1
  "${build}/obj/tb_coef" +seed="${seed}" | tee "${build}/run.log"
  grep -q '^PASS$' "${build}/run.log"
}

run_variant coef
run_variant coef_window -GREAD_ONLY_CLOCKS=60
