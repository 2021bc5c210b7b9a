#!/usr/bin/env bash
# Times the netlist of make synth block by block with OpenSTA. Usage: time_blocks.sh <netlist> <out>
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath "$1")
out=$2
mkdir -p "$out"

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
export TIMING_LIBS="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  $lib_dir/fakeram7_256x256.lib"
export NETLIST=$netlist

# MODULES
mapfile -t modules < <(sed -n 's/^module \\\{0,1\}\([^ (]*\).*/\1/p' "$netlist")
lane_modules=()
corrector=""
for module in "${modules[@]}"; do
  case $module in
    tic_skew_filter\$* | tic_skew_stage\$*) lane_modules+=("$module") ;;
    tic_skewcorr\$*) corrector=$module ;;
  esac
done

# One block a run, each held to the synthesis memory limit.
run_block() {
  local name=$1 top=$2 sdc=$3
  shift 3
  echo "timing $name"
  TIMING_TOP=$top SDC_FILE=$sdc SUMMARY=$out/$name.txt REPORT=$out/$name.rpt "$@" \
    prlimit --as=9000000000 sta -no_init -exit "$root/syn/block_timing.tcl" > "$out/$name.log" 2>&1
}

# BLOCKS
# The top is timed with the skew corrector as a shell, which holds every other unit and the
# paths between them. The corrector is timed with its filters and stages as shells, and every
# filter and stage on its own. The two large blocks run beside the small ones.
pids=()
if [[ -z ${LANES_ONLY:-} ]]; then
  run_block top tic_top "$root/syn/constraint.sdc" env PER_UNIT=1 BLACK_BOXES="$corrector" &
  pids+=($!)
  run_block skewcorr "$corrector" "$root/syn/units/constraint.sdc" \
    env BLACK_BOXES="${lane_modules[*]}" &
  pids+=($!)
fi
for module in "${lane_modules[@]}"; do
  name=${module##*.}
  flops=""
  # filt_i, sample_i and valid_i of a stage come straight from flops in the corrector
  if [[ $module == tic_skew_stage* ]]; then
    flops="filt_i sample_i valid_i"
  fi
  run_block "$name" "$module" "$root/syn/units/constraint.sdc" env UNIT_FLOP_INPUTS="$flops"
done
for pid in "${pids[@]}"; do
  wait "$pid"
done

status=0
lines="flops|all|failing_endpoints|reset_sync|failing_endpoints_from_reset_sync|reset_tree_flops"
lines+="|data_loads_of_reset_tree|hold"
for name in top skewcorr "${lane_modules[@]##*.}"; do
  grep -E "^($lines) " "$out/$name.txt" | sed "s/^/$name: /" || status=1
  grep -q "^failing_endpoints 0$" "$out/$name.txt" || status=1
done

# VERDICT
# A failing path, a block without a summary or a reset tree root that reaches data fails.
grep -q "^data_loads_of_reset_tree 0 *$" "$out/top.txt" || status=1
exit $status
