#!/usr/bin/env bash
# Build and run the tic_ingest unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/ingest"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

unit_build "${build}" tb_ingest \
  -Irtl \
  dv/unit/ingest/lint.vlt \
  rtl/tic_pkg.sv rtl/lib/tic_sync2.sv rtl/tic_framer.sv rtl/tic_ingest.sv \
  dv/formal/tic_gearbox_model.sv dv/formal/tic_ingest_checks.sv dv/formal/tic_ingest_bind.sv \
  dv/unit/ingest/tb_ingest.sv

if unit_step run; then
  unit_sim "${build}" tb_ingest "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
