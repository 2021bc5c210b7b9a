#!/usr/bin/env bash
# Usage: netlist.sh <netlist> <build>, writes <build>/netlist.v and <build>/filters.v
set -euo pipefail

# Icarus does not hold the whole netlist in 10 GB, so the shared modules of the skew corrector
# named in GATE_WORD are replaced by word-level netlists of the same RTL. By default these are
# the filters (66 % of the cells, no reset and no control) and the stages (16 %), which leaves
# the delay lines, windows and output of the corrector and every other unit at cell level.
word=${GATE_WORD:-tic_skew_filter tic_skew_stage}
pattern=$(echo "$word" | sed 's/ /|/g')
FILTER_MODULES=$(sed -En "s/^module \\\\(($pattern)\\\$[^ ]*) .*/\\1/p" "$1") \
  FILTER_NETLIST=$2/filters.v yosys -q -l "$2/filters.log" -c dv/gate/filters.tcl
awk -v pattern="^module \\\\\\\\($pattern)\\\\$" '$0 ~ pattern { skip = 1 } !skip { print }
  /^endmodule/ { skip = 0 }' "$1" > "$2/netlist.v"
