#!/usr/bin/env bash
# Usage: netlist.sh <netlist> <build>, writes <build>/netlist.v and <build>/filters.v
set -euo pipefail

# Neither Icarus nor Verilator holds the whole netlist in 10 GB, so its skew filters (66 % of
# the cells, no reset and no control) are replaced by word-level netlists of the same RTL.
FILTER_MODULES=$(sed -n 's/^module \\\(tic_skew_filter\$[^ ]*\) .*/\1/p' "$1") \
  FILTER_NETLIST=$2/filters.v yosys -q -l "$2/filters.log" -c dv/gate/filters.tcl
awk '/^module \\tic_skew_filter\$/ { skip = 1 } !skip { print } /^endmodule/ { skip = 0 }' "$1" \
  > "$2/netlist.v"
