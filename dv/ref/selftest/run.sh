#!/usr/bin/env bash
# Builds and runs the reference model self-test in build/ref2/selftest, or in REF_BUILD if set.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${REF_BUILD:-${root}/build/ref2/selftest}"
seed="${1:-1}"

source "${root}/dv/unit/verilator.sh"

# The run takes seconds, so the C++ is built at -O0, which halves the build.
unit_build "${build}" tic_ref_selftest \
  -MAKEFLAGS OPT_FAST=-O0 \
  -Wno-fatal -Wno-lint -Wno-style \
  "${root}/rtl/tic_pkg.sv" "${root}/rtl/tic_reg_pkg.sv" "${root}/rtl/tic_filter_pkg.sv" \
  "${root}/dv/ref/tic_ref_pkg.sv" "${root}/dv/ref/tic_src_pkg.sv" \
  "${root}/dv/ref/tic_selftest_pkg.sv" \
  "${root}/dv/ref/selftest/tic_ref_selftest.sv"

if unit_step run; then
  cd "${build}"
  unit_sim "${build}" tic_ref_selftest "${seed}"
  grep -q '^PASS' "$(unit_log "${build}")"
fi
