#!/usr/bin/env bash
# Build and run the library unit testbenches. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/top/unit/lib"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

status=0
for unit in rst_sync clock_gate ram_sp; do
  # Each run takes a fraction of a second, so the C++ is built at -O0, which compiles faster.
  unit_build "${build}/${unit}" "tb_${unit}" \
    -MAKEFLAGS OPT_FAST=-O0 \
    --timescale 1ns/1ps \
    -Irtl \
    "rtl/lib/tic_${unit}.sv" "dv/unit/lib/tb_${unit}.sv"
  if unit_step run; then
    if ! unit_sim "${build}/${unit}" "tb_${unit}" "${seed}" > /dev/null; then
      status=1
    fi
    grep -E "passed|Error|Fatal" "$(unit_log "${build}/${unit}")" || true
  fi
done
exit "${status}"
