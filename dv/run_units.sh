#!/usr/bin/env bash
# Runs every unit testbench and the generated-file checks, in parallel, and prints a summary.
set -u

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
LOGS="${LOGS:-${ROOT}/build/units}"
JOBS="${JOBS:-4}"

# NAME AND COMMAND
CHECKS=(
  "coef|bash dv/unit/coef/run.sh"
  "ingest|bash dv/unit/ingest/run.sh"
  "gocorr|bash dv/unit/gocorr/run.sh"
  "skewcorr|bash dv/unit/skewcorr/run.sh"
  "regs|bash dv/unit/regs/run.sh"
  "qual|bash dv/unit/qual/run.sh"
  "lib|bash dv/unit/lib/run.sh"
  "div|bash dv/unit/div/run.sh"
  "gain_est|bash dv/unit/gain_est/run.sh"
  "off_est|bash dv/unit/off_est/run.sh"
  "skew_est|bash dv/unit/skew_est/run.sh"
  "lms|bash dv/unit/lms/run.sh"
  "capture|bash dv/unit/capture/run.sh"
  "ref_model|bash dv/ref/selftest/run.sh"
  "ref_cal_model|bash dv/ref/selftest_cal/run.sh"
  "filter_package|python3 scripts/design_filters.py --check"
  "bweq_package|python3 scripts/design_bweq.py --check"
  "register_header|python3 scripts/check_header.py"
  "spur_sweep|python3 scripts/cascade_model.py"
  "loop_model|python3 scripts/calibration_model.py"
  "bw_loop_model|OMP_NUM_THREADS=1 python3 scripts/bweq_model.py --short"
)

# An optional ONLY list (names separated by spaces) runs a subset.
if [[ -n "${ONLY:-}" ]]; then
  selected=()
  for entry in "${CHECKS[@]}"; do
    [[ " ${ONLY} " == *" ${entry%%|*} "* ]] && selected+=("${entry}")
  done
  CHECKS=("${selected[@]}")
fi

rm -rf "${LOGS}"
mkdir -p "${LOGS}"
cd "${ROOT}"

run_one() {
  local name="${1%%|*}" command="${1#*|}"
  local start
  start=$(date +%s)
  bash -c "${command}" > "${LOGS}/${name}.log" 2>&1
  echo "$? $(( $(date +%s) - start ))" > "${LOGS}/${name}.result"
}
export -f run_one
export LOGS

# The longest checks start first, in this order, so that the last ones to finish are short.
LONG_CHECKS=(coef skewcorr loop_model bw_loop_model ref_cal_model regs ref_model lib skew_est gain_est capture qual)
for entry in "${CHECKS[@]}"; do
  rank=${#LONG_CHECKS[@]}
  for index in "${!LONG_CHECKS[@]}"; do
    [[ ${entry%%|*} == "${LONG_CHECKS[index]}" ]] && rank=${index}
  done
  printf '%02d %s\n' "${rank}" "${entry}"
done | sort -s -k1,1n | cut -d' ' -f2- | xargs -P "${JOBS}" -I{} bash -c 'run_one "$1"' _ {}

passed=0
failed=0
for entry in "${CHECKS[@]}"; do
  name="${entry%%|*}"
  read -r status seconds < "${LOGS}/${name}.result" 2>/dev/null || { status=255; seconds=0; }
  if [[ ${status} -eq 0 ]]; then
    passed=$((passed + 1))
    printf 'PASS   %-16s %4s s\n' "${name}" "${seconds}"
  else
    failed=$((failed + 1))
    printf 'FAIL   %-16s %4s s   exit %s, log in %s/%s.log\n' "${name}" "${seconds}" \
      "${status}" "${LOGS#"${ROOT}"/}" "${name}"
  fi
done
echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
