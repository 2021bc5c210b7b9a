#!/usr/bin/env bash
# Runs the SymbiYosys proofs of dv/formal. Usage: run.sh [proof ...], all proofs by default.
# FORMAL_BUILD, JOBS, FORMAL_TIMEOUT (CPU seconds per process of a proof) and FORMAL_WALL_TIMEOUT
# (wall-clock seconds per proof) override the defaults.
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${FORMAL_BUILD:-build/formal}"
jobs="${JOBS:-4}"
limit="${FORMAL_TIMEOUT:-3600}"
wall_limit="${FORMAL_WALL_TIMEOUT:-10800}"

cd "${root}"
mkdir -p "${build}"

if [[ $# -gt 0 ]]; then
  proofs=("$@")
else
  proofs=()
  for file in dv/formal/*.sby; do
    proofs+=("$(basename "${file}" .sby)")
  done
fi

# The longest proofs start first, in this order, so that on two cores the last ones to finish
# are short. coef_build is the longest single solver run.
LONG_PROOFS=(coef_build builder_bounds coef_store coef_bank ingest_gearbox coef_whole)
ordered=()
for proof in "${LONG_PROOFS[@]}"; do
  [[ " ${proofs[*]} " == *" ${proof} "* ]] && ordered+=("${proof}")
done
for proof in "${proofs[@]}"; do
  [[ " ${LONG_PROOFS[*]} " == *" ${proof} "* ]] || ordered+=("${proof}")
done

# Each proof runs in its own folders, one per task, and leaves its result and time in a file of
# its own. A proof fails when any task times out, errors or ends undecided.
run_proof() {
  local proof="$1" start status
  start=$(date +%s)
  if [[ ! -f "dv/formal/${proof}.sby" ]]; then
    echo "missing dv/formal/${proof}.sby" > "${build}/${proof}.log"
    status=FAIL
  elif (
    # The limit is on CPU time, so that a proof that shares two cores with the rest of CI is not
    # stopped for the load alone. A solver past it is killed, and its proof fails.
    ulimit -t "${limit}"
    exec timeout "${wall_limit}" sby -f --prefix "${build}/${proof}" "dv/formal/${proof}.sby"
  ) > "${build}/${proof}.log" 2>&1; then
    status=PASS
  else
    status=FAIL
  fi
  echo "${status} ${proof} ($(($(date +%s) - start)) s)" > "${build}/${proof}.result"
}

for proof in "${ordered[@]}"; do
  rm -f "${build}/${proof}.result"
  while [[ $(jobs -rp | wc -l) -ge ${jobs} ]]; do
    wait -n
  done
  run_proof "${proof}" &
done
wait

# REPORT
passed=0
failed=0
for proof in "${proofs[@]}"; do
  if [[ -f "${build}/${proof}.result" ]]; then
    line="$(cat "${build}/${proof}.result")"
  else
    line="FAIL ${proof} (no result)"
  fi
  echo "${line}"
  if [[ "${line}" == PASS* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "  log in ${build}/${proof}.log"
  fi
done
echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
