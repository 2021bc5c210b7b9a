# Verilator build and run steps shared by the unit testbenches, sourced by each run.sh.

# STEPS
# UNIT_STEPS picks any of "lint", "build" and "run". The mutant runner builds a copy once and runs
# it once per mutant, with UNIT_PLUSARGS added to the run and UNIT_TAG naming its log.
UNIT_STEPS="${UNIT_STEPS:-lint build run}"
UNIT_PLUSARGS="${UNIT_PLUSARGS:-}"
UNIT_TAG="${UNIT_TAG:-}"

# BUILD OPTIONS
# Flops without a reset and variables without an initial value start from random values,
# drawn from the run's seed. The C++ is built at -O1 as one file, which takes about half the
# compile time of the default split build at -Os and costs little run time. With ccache the
# Verilator run-time library is compiled once for all unit and mutant builds.
unit_make_flags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 VM_PARALLEL_BUILDS=0"
command -v ccache > /dev/null && unit_make_flags+=" OBJCACHE=ccache"
UNIT_BUILD_OPTIONS=(
  --binary
  --timing
  --assert
  -j "${JOBS:-4}"
  --x-assign unique
  --x-initial unique
  -MAKEFLAGS "${unit_make_flags}"
)

unit_step() {
  [[ " ${UNIT_STEPS} " == *" $1 "* ]]
}

# Usage: unit_build DIR TOP OPTIONS_AND_FILES... builds DIR/obj/TOP, log in DIR/build.log
unit_build() {
  local dir="$1" top="$2"
  shift 2
  unit_step build || return 0
  mkdir -p "${dir}"
  if ! verilator "${UNIT_BUILD_OPTIONS[@]}" --top-module "${top}" --Mdir "${dir}/obj" -o "${top}" \
      "$@" > "${dir}/build.log" 2>&1; then
    tail -n 30 "${dir}/build.log"
    echo "build of ${top} failed, log in ${dir}/build.log"
    return 1
  fi
}

# Usage: unit_log DIR prints the run log name, one per UNIT_TAG.
unit_log() {
  echo "$1/run${UNIT_TAG:+_${UNIT_TAG}}.log"
}

# Usage: unit_sim DIR TOP SEED PLUSARGS... runs DIR/obj/TOP into its log and returns its status.
# The output is also printed as it comes, so that the mutant runner can stop a run at its first
# failing check.
unit_sim() {
  local dir="$1" top="$2" seed="$3"
  shift 3
  local log status=0
  local -
  set -o pipefail
  log="$(unit_log "${dir}")"
  # shellcheck disable=SC2086
  "${dir}/obj/${top}" +verilator+seed+"${seed}" +verilator+rand+reset+2 "$@" ${UNIT_PLUSARGS} \
    2>&1 | tee "${log}" || status=$?
  return "${status}"
}
