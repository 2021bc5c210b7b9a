#!/usr/bin/env bash
# Builds and runs the reference model self-test in build/ref2/selftest, or in REF_BUILD if set.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${REF_BUILD:-${root}/build/ref2/selftest}"
mkdir -p "${build}"

verilator --binary --timing -j 0 -Wno-fatal -Wno-lint -Wno-style \
  -Mdir "${build}/obj" --top-module tic_ref_selftest \
  "${root}/rtl/tic_pkg.sv" "${root}/rtl/tic_reg_pkg.sv" "${root}/rtl/tic_filter_pkg.sv" \
  "${root}/dv/ref/tic_ref_pkg.sv" "${root}/dv/ref/tic_src_pkg.sv" \
  "${root}/dv/ref/selftest/tic_ref_selftest.sv" >"${build}/build.log" 2>&1 ||
  { cat "${build}/build.log"; exit 1; }

cd "${build}"
./obj/Vtic_ref_selftest | tee "${build}/run.log"
grep -q '^PASS' "${build}/run.log"
