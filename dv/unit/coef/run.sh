#!/usr/bin/env bash
# Build and run the tic_coef unit testbench. Usage: run.sh [seed]
# Runs twice, with the package read-only window and with a raised one (60 clocks)
# so that the delayed bank write is exercised whatever SKEWCORR_LATENCY is.
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

# The testbench checks every lane of both banks in every clock. Loops left rolled keep its
# initial block from unrolling into one C++ function too large to compile quickly.
build_variant() {
  local build="${root}/build/coef/$1"
  shift
  unit_build "${build}" tb_coef \
    -Wno-fatal \
    --unroll-count 4 \
    -Irtl \
    "$@" \
    dv/unit/coef/lint.vlt \
    rtl/tic_pkg.sv rtl/tic_coef_builder.sv rtl/tic_coef.sv dv/formal/tic_formal_coef_pkg.sv \
    dv/formal/tic_formal_flight.sv dv/formal/tic_formal_build_state.sv \
    dv/formal/tic_formal_built_fields.sv dv/formal/tic_formal_settled.sv \
    dv/formal/tic_coef_checks.sv \
    dv/formal/tic_coef_bind.sv dv/unit/coef/tb_coef.sv
}

run_variant() {
  local build="${root}/build/coef/$1"
  if unit_step run; then
    unit_sim "${build}" tb_coef "${seed}" +seed="${seed}"
    grep -q '^PASS$' "$(unit_log "${build}")"
  fi
}

# BUILD BOTH, THEN RUN
build_variant coef &
first=$!
build_variant coef_window -GREAD_ONLY_CLOCKS=60 &
second=$!
status=0
wait "${first}" || status=1
wait "${second}" || status=1
[[ ${status} -eq 0 ]]

run_variant coef
run_variant coef_window
