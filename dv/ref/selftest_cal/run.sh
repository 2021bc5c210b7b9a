#!/usr/bin/env bash
# Builds and runs the calibration model self-test in build/ref_cal, or in REF_BUILD if set.
# CAL_PKG replaces the model package, to run the self-test against a modified copy.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${REF_BUILD:-${root}/build/ref_cal}"
cal_pkg="${CAL_PKG:-${root}/dv/ref/tic_ref_cal_pkg.sv}"
seed="${1:-1}"

source "${root}/dv/unit/verilator.sh"

# The run takes seconds, so the C++ is built at -O0, which halves the build.
unit_build "${build}" tic_ref_cal_selftest \
  -MAKEFLAGS OPT_FAST=-O0 \
  -Wno-fatal -Wno-lint -Wno-style \
  "${root}/rtl/tic_pkg.sv" "${root}/rtl/tic_reg_pkg.sv" "${root}/rtl/tic_filter_pkg.sv" \
  "${root}/rtl/tic_qual_pkg.sv" \
  "${root}/dv/ref/tic_ref_pkg.sv" "${root}/dv/ref/tic_src_pkg.sv" \
  "${root}/dv/ref/tic_selftest_pkg.sv" "${cal_pkg}" \
  "${root}/dv/ref/selftest_cal/tic_ref_cal_selftest.sv"

if unit_step run; then
  cd "${build}"
  unit_sim "${build}" tic_ref_cal_selftest "${seed}"
  grep -q '^PASS' "$(unit_log "${build}")"
fi
