#!/usr/bin/env bash
# Build and run the tic_capture unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/capture"
seed="${1:-1}"
rtl=(rtl/tic_pkg.sv rtl/tic_capture_pkg.sv rtl/lib/tic_ram_sp.sv rtl/tic_capture.sv)

cd "${root}"
source dv/unit/verilator.sh

if unit_step lint; then
  verilator --lint-only -Wall -Irtl syn/verilator_waivers.vlt dv/unit/capture/lint.vlt \
    "${rtl[@]}" --top-module tic_capture
  slang -q -Irtl "${rtl[@]}" --top tic_capture -Wunassigned-variable -Wundriven-net -Werror
fi

# The run takes seconds, so the C++ is built at -O0, which halves the build.
unit_build "${build}" tb_capture \
  -MAKEFLAGS OPT_FAST=-O0 \
  -Wno-fatal \
  -Irtl \
  dv/unit/capture/lint.vlt \
  "${rtl[@]}" \
  dv/unit/capture/tb_capture.sv

if unit_step run; then
  unit_sim "${build}" tb_capture "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
