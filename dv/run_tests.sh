#!/usr/bin/env bash
set -u

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
BUILD="${BUILD:-${ROOT}/build/tb}"
JOBS="${JOBS:-8}"
# Limit of one test run in CPU seconds, and a wall-clock limit well above it
TIMEOUT="${TIMEOUT:-600}"
WALL_TIMEOUT="${WALL_TIMEOUT:-3600}"
# COVERAGE=1 builds with line, branch and cover point counters, and each run writes its own data
# file to coverage/ in the build folder for make coverage, also when it fails.
COVERAGE="${COVERAGE:-0}"
# TEST_STEPS picks "build", "run" or both. The mutant runner builds a copy once and runs it once
# per mutant, with TEST_PLUSARGS added to every run and TEST_TAG naming its log folder.
TEST_STEPS="${TEST_STEPS:-build run}"
TEST_PLUSARGS="${TEST_PLUSARGS:-}"
TEST_TAG="${TEST_TAG:-}"
LOGS="${BUILD}/logs${TEST_TAG:+-${TEST_TAG}}"

# TESTS AND SEEDS
TESTS=(
  "reg_map 11"
  "host_banks 23"
  "test_mode 29"
  "bounds 37"
  "bypass 41"
  "cal_commit 53"
  "latency 61"
  "reset_core 71"
  "reset_apb 83"
  "valid_drop 97"
  "flags 101"
  "mode_8way 113"
  "soak 127"
  "soak 227"
  "sb_selfcheck 131"
  "cal_states 139"
  "cal_phase_wrap 307"
  "cal_valid_drop 311"
  "cal_mu_midbatch 313"
  "cal_depth 317"
  "cal_ref_power 331"
  "cal_slew 337"
  "cal_stage_ctrl 347"
  "cal_slip 349"
  "cal_rollback 353"
  "cal_rollback_auto 359"
  "cal_track_rule 367"
  "cal_hold 373"
  "cal_hold_restart 391"
  "cal_hold_8way 397"
  "cal_qual_latch 393"
  "cal_rollback_abort 379"
  "cal_offset_track 383"
  "cal_commit_held 389"
  "cal_commit_held_guard 977"
  "cal_commit_enable_guard 983"
  "cal_commit_guard_window 991"
  "cal_collide 499"
  "cal_collide_abort 487"
  "cal_collide_off 463"
  "cal_collide_mode 467"
  "cal_collide_merge 479"
  "cal_collide_merge_point 1153"
  "converge 706"
  "converge 707"
  "converge 711"
  "converge 719"
  "converge 724"
  "converge 729"
  "converge_8way 776"
  "converge_8way 783"
  "skew_error 747"
  "skew_limit 751"
  "skew_limit_8way 757"
  "interf_tone1 801"
  "interf_tone3 803"
  "interf_clip 809"
  "interf_impulse 811"
  "interf_off 821"
  "interf_slip 823"
  "interf_tone1_8way 841"
  "interf_tone3_8way 845"
  "interf_clip_8way 847"
  "interf_impulse_8way 853"
  "interf_off_8way 859"
  "interf_slip_8way 855"
  "interf_fs16_reset 827"
  "interf_spread 835"
  "interf_spread_auto 831"
  "interf_spread_8way 857"
  "interf_spread_8way_auto 861"
  "interf_duty 829"
  "cal_clip 463"
  "mode_switch 401"
  "cal_phase_wrap_8way 409"
  "cal_mu_midbatch_8way 419"
  "irq 421"
  "capture 431"
  "capture_8way 433"
  "capture_history 439"
  "capture_reset 443"
  "capture_slip 457"
  "capture_collide 461"
  "capture_sources 471"
  "duty 449"
  "held_last_beat_disable 901"
  "held_last_beat_mode 903"
  "apb_reset_batch 907"
  "abort_rollback_done 911"
  "clip_count_in_hold 913"
  "clip_after_hold 917"
  "held_mode_change_gated 919"
  "reset_track 923"
  "reset_track_8way 929"
  "cal_ref_power_converge 937"
  "cal_depth_stuck 941"
  "converge_8way_reset 972"
  "reset_in_apb_reset 943"
  "reset_apb_commit 947"
  "cal_div_zero_interval 953"
  "cal_div_ovf_dropped 967"
  "mode_drain 971"
  "commit_mode_ovr 977"
  "drain_clip_8way 983"
  "counter_strobe 991"
  "clamp_count 997"
  "held_update_rollback 1031"
  "held_update_mode 1033"
  "held_update_disable 1039"
  "held_update_apply 1049"
  "commit_off_ovr 1051"
  "commit_behind_ovr 1061"
  "commit_held_ovr 1063"
  "soak_cal 8"
  "soak_cal 53"
  "soak_cal 61"
  "soak_cal 84"
  "soak_cal 1101"
  "soak_cal 1109"
  "soak_cal 1130"
  "soak_cal 1138"
  "soak_cal 1203"
  "soak_cal 1213"
  "soak_cal 1222"
  "soak_cal 1228"
  "soak_cal 1233"
  "soak_cal 1312"
  "soak_cal 1319"
  "held_rollback_apply 1051"
  "held_rollback_mode 1053"
  "held_rollback_disable 1061"
  "cal_commit_guard_rollback 1063"
  "apb_reset_edge 1069"
  "core_release_clip 1087"
  "capture_apb_reset 1091"
  "held_mode_write 1093"
  "capture_reset_edge 1097"
  "status_swap_read 1117"
  "capture_trigger_apb_reset 1123"
  "reset_first_access 1129"
  "core_release_capture 1151"
  "drain_rollback_apply 1131"
  "drain_rollback_cal 1133"
  "qual_write 1139"
  "reg_strobe 1171"
  "capture_end_trigger 1181"
  "irq_w1c_edge 1187"
  "counter_read_edge 1193"
  "history_enable_edge 1201"
  "cal_host_writes 1207"
  "clamp_clock 1163"
  "clamp_reset 1171"
  "abort_rollback_apply 1181"
  "abort_rollback_reject 1187"
  "drain_core_reset 1163"
  "drain_apb_reset 1171"
  "drain_reset_mode_done 1283"
  "mode_first_abort 1181"
  "mode_batch_end 1187"
  "capture_mode_switch 1193"
  "mode_enable_switch 1249"
  "cal_slip_run 1163"
  "cal_slip_run_clear 1171"
  "cal_slip_run_8way 1181"
  "drain_ovr_reset 1187"
  "commit_chain_apply 1213"
  "commit_chain_rollback 1217"
  "commit_chain_auto 1223"
  "commit_chain_auto_8way 1229"
  "commit_chain 1259"
  "held_rollback_chain 1277"
  "nominal_edge 901"
)

# LIST names a file of "name seed" lines that replaces the list above, and an optional ONLY
# list (names separated by spaces) runs a subset.
if [[ -n "${LIST:-}" ]]; then
  mapfile -t TESTS < <(grep -v '^#' "${LIST}" | grep .)
fi
if [[ -n "${ONLY:-}" ]]; then
  selected=()
  for entry in "${TESTS[@]}"; do
    read -r name _ <<< "${entry}"
    [[ " ${ONLY} " == *" ${name} "* ]] && selected+=("${entry}")
  done
  TESTS=("${selected[@]}")
fi

# BUILD
[[ " ${TEST_STEPS} " == *" build "* ]] && rm -rf "${BUILD}"
rm -rf "${LOGS}"
mkdir -p "${LOGS}"
cd "${ROOT}"
build_start=$(date +%s)

# Line and branch counters go in rtl/ only (dv/coverage.vlt), the cover points stay everywhere.
coverage_options=()
if [[ ${COVERAGE} == 1 ]]; then
  coverage_options=(--coverage-line --coverage-user dv/coverage.vlt dv/tb/tic_coverage_exit.sv)
  mkdir -p "${BUILD}/coverage"
  printf '%s\n' "${TESTS[@]}" > "${BUILD}/coverage/runs.txt"
fi

# The generated C++ is large, so it is split into one group per job and built with -O1 to keep
# the build short. Flops without a reset and uninitialized variables start random, from the seed.
verilate() {
  verilator --cc --exe --main --timing --assert -j "${JOBS}" --output-groups "${JOBS}" \
    "${coverage_options[@]}" \
    --top-module tic_tb --Mdir "${BUILD}/obj" -o tic_tb \
    --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style --output-split-cfuncs 300 \
    --x-assign unique --x-initial unique \
    -f rtl/tic_top.f \
    +incdir+dv/tb +incdir+dv/tests \
    dv/ref/tic_ref_pkg.sv dv/ref/tic_ref_cal_pkg.sv dv/ref/tic_src_pkg.sv \
    dv/tb/tic_dut_if.sv dv/tb/tic_tb_pkg.sv dv/tests/tic_tests_pkg.sv dv/tb/tic_tb.sv \
    dv/tb/tic_cover_regs.sv dv/tb/tic_cover_ctrl.sv dv/tb/tic_cover_capture.sv
}

# Every test task is inlined into the one coroutine of the initial block that calls run_test,
# and gcc needs minutes to optimize a function that size. Its file is moved to the run-once
# classes, which are built at -O0.
demote_initial() {
  local classes="${BUILD}/obj/Vtic_tb_classes.mk"
  local file name group
  for file in $(grep -l '^VlCoroutine Vtic_tb___024root___eval_initial__' \
      "${BUILD}"/obj/Vtic_tb___024root__[0-9]*.cpp); do
    name=$(basename "${file}" .cpp)
    if grep -q "^  ${name} \\\\$" "${classes}"; then
      sed -i "/^  ${name} \\\\$/d" "${classes}"
    elif grep -q run_test "${file}"; then
      # With few jobs Verilator can put the file of run_test into a fast output group, where
      # gcc spent more than 20 minutes of CPU time on it at -O1, so it is taken out.
      group=$(grep -l "^#include \"${name}.cpp\"$" "${BUILD}"/obj/Vtic_tb_vm_classes_[0-9]*.cpp) \
        || continue
      sed -i "/^#include \"${name}.cpp\"$/d" ${group}
    else
      continue
    fi
    sed -i "s/^VM_CLASSES_SLOW += \\\\$/&\n  ${name} \\\\/" "${classes}"
  done
}

compile() {
  local cache=()
  command -v ccache > /dev/null && cache=(OBJCACHE=ccache)
  make -C "${BUILD}/obj" -f Vtic_tb.mk -j "${JOBS}" "${cache[@]}" \
    OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
}

if [[ " ${TEST_STEPS} " == *" build "* ]]; then
  if ! { verilate && demote_initial && compile; } > "${BUILD}/build.log" 2>&1; then
    tail -n 40 "${BUILD}/build.log"
    echo "build failed, log in ${BUILD}/build.log"
    echo "0 passed, ${#TESTS[@]} failed"
    exit 1
  fi
  echo "build: $(( $(date +%s) - build_start )) s"
fi
[[ " ${TEST_STEPS} " == *" run "* ]] || exit 0

# RUN
run_one() {
  local name="$1" seed="$2"
  local log="${LOGS}/${name}_${seed}.log"
  local start status
  start=$(date +%s)
  # calibration runs from reset need about 135,000 clocks, and tests write files under +OUT
  local cycles=()
  [[ " converge converge_8way skew_error skew_limit skew_limit_8way " == *" ${name} "* ]] && cycles=(+MAX_CYCLES=300000)
  # Design assertions must not stop the run, they are counted from the log. The run is limited
  # in CPU time rather than wall-clock time, so that a loaded machine does not fail a test.
  (
    ulimit -t "${TIMEOUT}"
    exec timeout "${WALL_TIMEOUT}" "${BUILD}/obj/tic_tb" +TEST="${name}" +SEED="${seed}" \
      +verilator+seed+"${seed}" +verilator+rand+reset+2 +verilator+error+limit+100000 \
      +OUT="${BUILD}/out${TEST_TAG:+-${TEST_TAG}}" \
      +verilator+coverage+file+"${BUILD}/coverage/${name}_${seed}.dat" "${cycles[@]}" \
      ${TEST_PLUSARGS}
  ) > "${log}" 2>&1
  status=$?
  echo "${name} ${status} $(( $(date +%s) - start ))" > "${LOGS}/${name}_${seed}.result"
}
export -f run_one
export BUILD LOGS TIMEOUT WALL_TIMEOUT TEST_TAG TEST_PLUSARGS

# Longest runs first, so that the last ones to finish are short. The interference tests take
# about twice as long as a convergence run and duty about as long, with the spur checks they
# run in Python.
LONG_TESTS=" cal_depth converge converge_8way skew_limit skew_limit_8way skew_error cal_states"
LONG_TESTS+=" interf_tone1 interf_tone3 interf_clip interf_impulse interf_off interf_slip"
LONG_TESTS+=" interf_tone1_8way interf_tone3_8way interf_clip_8way interf_impulse_8way"
LONG_TESTS+=" interf_off_8way interf_slip_8way"
LONG_TESTS+=" interf_fs16_reset interf_spread interf_spread_auto interf_spread_8way"
LONG_TESTS+=" interf_spread_8way_auto interf_duty"
LONG_TESTS+=" duty cal_collide cal_collide_abort cal_collide_merge_point mode_switch"
LONG_TESTS+=" converge_8way_reset "
for entry in "${TESTS[@]}"; do
  read -r name _ <<< "${entry}"
  [[ ${LONG_TESTS} == *" ${name} "* ]] && echo "0 ${entry}" || echo "1 ${entry}"
done | sort -s -k1,1 | cut -d' ' -f2- | xargs -P "${JOBS}" -L 1 bash -c 'run_one "$0" "$1"'

# REPORT
passed=0
failed=0
known=0
for entry in "${TESTS[@]}"; do
  read -r name seed <<< "${entry}"
  log="${LOGS}/${name}_${seed}.log"
  read -r _ status seconds < "${LOGS}/${name}_${seed}.result" 2>/dev/null || { status=255; seconds=0; }
  design_asserts=$(grep -c "Assertion failed in tic_tb.u_dut" "${log}" 2>/dev/null)
  design_asserts=${design_asserts:-0}
  reason=""
  if [[ -f "${ROOT}/dv/tests/known_issues.txt" ]]; then
    reason=$(awk -v n="${name}" -v s="${name}:${seed}" '$1 == n || $1 == s {
      $1 = ""; sub(/^ /, ""); print; exit }' "${ROOT}/dv/tests/known_issues.txt")
  fi
  if [[ ${status} -eq 0 && ${design_asserts} -eq 0 ]] && grep -q "^PASS ${name}\$" "${log}"; then
    passed=$((passed + 1))
    printf 'PASS   %-12s seed %-4s %4s s%s\n' "${name}" "${seed}" "${seconds}" \
      "${reason:+   (listed as known issue, now passes)}"
  elif [[ -n "${reason}" ]]; then
    known=$((known + 1))
    printf 'KNOWN  %-12s seed %-4s %4s s   %s\n' "${name}" "${seed}" "${seconds}" "${reason}"
  else
    failed=$((failed + 1))
    why="exit ${status}"
    [[ ${status} -eq 124 ]] && why="wall-clock timeout"
    [[ ${status} -eq 152 || ${status} -eq 137 ]] && why="CPU time limit"
    [[ ${design_asserts} -gt 0 ]] && why="${why}, ${design_asserts} design assertion failures"
    first=$(grep -v "u_dut\|ignored due" "${log}" | grep -m1 -E '%Error|%Fatal' | cut -c1-150)
    printf 'FAIL   %-12s seed %-4s %4s s   %s %s\n' "${name}" "${seed}" "${seconds}" "${why}" "${first}"
  fi
done
[[ ${known} -gt 0 ]] && echo "${known} known issues, not counted"
echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
