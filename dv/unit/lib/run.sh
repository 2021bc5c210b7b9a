#!/usr/bin/env bash
# Build and run the library unit testbenches. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/top/unit/lib"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

status=0
for unit in rst_sync clock_gate ram_sp; do
  verilator --binary --timing --assert --timescale 1ns/1ps \
    -Irtl --top-module "tb_${unit}" -Mdir "${build}/${unit}" -o "tb_${unit}" \
    "rtl/lib/tic_${unit}.sv" "dv/unit/lib/tb_${unit}.sv" > "${build}/${unit}_build.log" 2>&1

  # flops start from random values, as after power-up
  if ! "${build}/${unit}/tb_${unit}" +verilator+seed+"${seed}" +verilator+rand+reset+2 \
      > "${build}/${unit}_run.log" 2>&1; then
    status=1
  fi
  grep -E "passed|Error|Fatal" "${build}/${unit}_run.log" || true
done
exit "${status}"
