#!/usr/bin/env bash
# Usage: ingest_eq.sh <build> <netlist> [depth], bounded equivalence of tic_ingest and its netlist.
# RTL_DIR names the RTL the netlist was synthesized from, rtl/ by default.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$1
netlist=$(realpath "$2")
depth=${3:-40}
rtl=$(realpath "${RTL_DIR:-$root/rtl}")
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$build"
cd "$build"

# NETLIST MODULE
# The unit keeps its hierarchy in the netlist of tic_top, with tic_framer and tic_sync2 inside.
awk '/^module \\tic_ingest\$/ { keep = 1 } keep { print } keep && /^endmodule/ { exit }' \
  "$netlist" | sed '1s/^module [^ ]* /module tic_ingest_net /' > ingest_net.v
[[ -s ingest_net.v ]] || { echo "no tic_ingest module in $netlist" >&2; exit 1; }
{
  head -1 ingest_net.v
  grep -E '^\s*(input|output) ' ingest_net.v
  echo endmodule
} > ingest_net_ports.v

# MITER
# The cells come from the Liberty functions, so the flops are set/reset flops. async2sync turns
# the asynchronous resets of both sides into a cycle-level input, so a release at a clock edge
# counts from that edge on both sides.
cat > eq.ys <<EOT
read_liberty -overwrite -ignore_miss_func $lib/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
read_liberty -overwrite -ignore_miss_func $lib/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz
read_liberty -overwrite -ignore_miss_func $lib/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
read_liberty -overwrite -ignore_miss_func $lib/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz
read_liberty -overwrite -ignore_miss_func $lib/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
read_slang -D SYNTHESIS -D FORMAL --empty-blackboxes +incdir+$rtl $rtl/tic_pkg.sv \
  $rtl/lib/tic_sync2.sv $rtl/tic_framer.sv $rtl/tic_ingest.sv ingest_net_ports.v \
  $root/dv/gate/tic_ingest_eq.sv --top tic_ingest_eq
read_verilog -overwrite ingest_net.v
hierarchy -check -top tic_ingest_eq
proc
flatten
async2sync
dffunmap
opt_clean
select -assert-none t:*_ASAP7_75t_R
write_rtlil ingest_eq.il
EOT
yosys -q -l eq.log eq.ys

cat > ingest_eq.sby <<EOT
[options]
mode bmc
depth $depth

[engines]
smtbmc yices

[script]
read_rtlil ingest_eq.il
prep -top tic_ingest_eq

[files]
ingest_eq.il
EOT
sby -f ingest_eq.sby
