#!/usr/bin/env bash
# Builds and runs the calibration model self-test in build/ref_cal, or in REF_BUILD if set.
# CAL_PKG replaces the model package, to run the self-test against a modified copy.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${REF_BUILD:-${root}/build/ref_cal}"
cal_pkg="${CAL_PKG:-${root}/dv/ref/tic_ref_cal_pkg.sv}"
mkdir -p "${build}"

verilator --binary --timing -j 0 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "${build}/obj" --top-module tic_ref_cal_selftest \
  "${root}/rtl/tic_pkg.sv" "${root}/rtl/tic_reg_pkg.sv" "${root}/rtl/tic_filter_pkg.sv" \
  "${root}/dv/ref/tic_ref_pkg.sv" "${root}/dv/ref/tic_src_pkg.sv" "${cal_pkg}" \
  "${root}/dv/ref/selftest_cal/tic_ref_cal_selftest.sv" >"${build}/build.log" 2>&1 ||
  { cat "${build}/build.log"; exit 1; }

cd "${build}"
./obj/Vtic_ref_cal_selftest | tee "${build}/run.log"
grep -q '^PASS' "${build}/run.log"
