#!/usr/bin/env bash
# Build and run the tic_qual unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/top/unit/qual"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert --timescale 1ns/1ps \
  -Irtl --top-module tb_qual -Mdir "${build}/obj" -o tb_qual \
  rtl/tic_pkg.sv rtl/tic_qual.sv dv/unit/qual/tb_qual.sv > "${build}/build.log" 2>&1

"${build}/obj/tb_qual" +verilator+seed+"${seed}" | tee "${build}/run.log"
grep -q " 0 failed$" "${build}/run.log"
