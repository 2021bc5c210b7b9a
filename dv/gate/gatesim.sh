#!/usr/bin/env bash
# Usage: gatesim.sh <build> <test> <seed> <netlist>
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$1
test=$2
seed=$3
shift 3
jobs=${JOBS:-2}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

mkdir -p "$build"
cd "$root"

# NETLIST
# Every module of the netlist becomes a library of its own, children first, and a parent sees
# the wrappers of its children only. A shared skew filter is built once for its 16 lanes, and
# no process holds more than one module. Verilator's own hierarchical mode first elaborates
# the whole netlist and ran out of 6 GB there. The cells are compiled at -O0, because the 52,652
# cells of tic_coef alone give 69 MB of C++. GATE_RTL names units that are taken from rtl/.
# DFFASRHQNx1 comes from dv/gate/dffasr_model.v, because Verilator does not run the table of the
# platform model as a flop.
python3 dv/gate/split_modules.py "$1" "$build/modules" tic_top ${GATE_RTL:-}
rtl=()
if [[ -n ${GATE_RTL:-} ]]; then
  rtl=(rtl/tic_pkg.sv rtl/tic_filter_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_skew_pkg.sv
    rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv -y rtl -y rtl/lib +libext+.sv)
fi

mkdir -p "$build/lib"
start=$(date +%s)
libraries=()
while read -r module children; do
  library=$build/lib/$module
  libraries+=("$(realpath -m "$library/lib$module.a")")
  if [[ $library/lib$module.a -nt $build/modules/$module.v && \
    $library/lib$module.a -nt dv/gate/dffasr_model.v ]]; then
    continue
  fi
  wrappers=()
  for child in $children; do
    wrappers+=("$build/lib/$child/$child.sv")
  done
  {
    verilator --cc --lib-create "$module" --top-module "$module" --assert -j "$jobs" \
      --Mdir "$library" -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ps/1ps \
      --x-assign unique --x-initial unique --output-split-cfuncs 300 +incdir+rtl "${rtl[@]}" \
      "$build/modules/$module.v" "${wrappers[@]}" dv/gate/dffasr_model.v \
      -v dv/gate/fakeram7_256x256.v \
      -v "$cells/asap7sc7p5t_AO_RVT_TT_201020.v" -v "$cells/asap7sc7p5t_INVBUF_RVT_TT_201020.v" \
      -v "$cells/asap7sc7p5t_OA_RVT_TT_201020.v" -v "$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v" \
      -v "$cells/asap7sc7p5t_SIMPLE_RVT_TT_201020.v" -v "$cells/empty.v"
    make -C "$library" -f "V$module.mk" -j "$jobs" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
      "lib$module.a"
  } > "$library.log" 2>&1
  echo "$module: $(( $(date +%s) - start )) s"
done < "$build/modules/order.txt"
echo "netlist build: $(( $(date +%s) - start )) s"

# TESTBENCH
# The packages of rtl/ give the testbench its types and constants. As in dv/run_tests.sh, the
# initial block that holds every test task is moved to the classes built at -O0, because gcc
# needs many minutes for it at -O1.
start=$(date +%s)
{
  verilator --cc --exe --main --timing --assert -j "$jobs" --output-groups "$jobs" \
    --top-module tic_tb --Mdir "$build/obj" -o tic_gate_tb +define+TIC_GATE_LEVEL \
    --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --output-split-cfuncs 300 \
    +incdir+rtl +incdir+dv/tb +incdir+dv/tests \
    rtl/tic_pkg.sv rtl/tic_filter_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_skew_pkg.sv \
    rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv \
    dv/ref/tic_ref_pkg.sv dv/ref/tic_ref_cal_pkg.sv dv/ref/tic_src_pkg.sv \
    dv/tb/tic_dut_if.sv dv/tb/tic_tb_pkg.sv dv/tests/tic_tests_pkg.sv dv/tb/tic_tb.sv \
    "$build/lib/tic_top/tic_top.sv" -LDFLAGS "-Wl,--start-group ${libraries[*]} -Wl,--end-group"
  classes="$build/obj/Vtic_tb_classes.mk"
  for file in $(grep -l '^VlCoroutine Vtic_tb___024root___eval_initial__' \
      "$build"/obj/Vtic_tb___024root__[0-9]*.cpp); do
    name=$(basename "$file" .cpp)
    grep -q "^  $name \\\\$" "$classes" || continue
    sed -i -e "/^  $name \\\\$/d" -e "s/^VM_CLASSES_SLOW += \\\\$/&\\n  $name \\\\/" "$classes"
  done
  make -C "$build/obj" -f Vtic_tb.mk -j "$jobs" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
} > "$build/build.log" 2>&1
echo "testbench build: $(( $(date +%s) - start )) s"

# RUN
"$build/obj/tic_gate_tb" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
  +verilator+rand+reset+2 +verilator+error+limit+100000 +OUT="$build/out" \
  | tee "$build/$test.log"

# VERDICT
# As in dv/run_tests.sh, an assertion of the design fails the run, whatever the scoreboard says.
asserts=$(grep -c "Assertion failed in tic_tb.u_dut" "$build/$test.log" || true)
if [[ $asserts -ne 0 ]]; then
  echo "FAIL $test: $asserts assertions of the design"
  exit 1
fi
grep -q "^PASS $test" "$build/$test.log"
