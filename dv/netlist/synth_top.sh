#!/usr/bin/env bash
# Whole-block netlist of rft_top at the reduced configuration of top_cfg.txt, by the flow's own synthesis
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
flow=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}
work=${BUILD:-$root/build}/netlist/top
results=$work/flow/results/asap7/rft_top/base
cfg=$(grep -v '^#' "$root/dv/netlist/top_cfg.txt" | tr -d ' \n')
mkdir -p "$work/flow"

rm -f "$results/1_2_yosys.v"
start=$(date +%s)
# RFT_CFG goes through the environment because the flow splits command-line values at commas
if ! RFT_CFG="$cfg" /usr/bin/time -f "peak_kb %M" -o "$work/synth.time" env TMPDIR=/tmp make -f "$flow/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" RFT_UNIT=rft_top \
  WORK_HOME="$work/flow" NUM_CORES="${NUM_CORES:-2}" synth > "$work/synth.log" 2>&1; then
  echo "FAIL synthesis of rft_top; see $work/synth.log"
  exit 1
fi
if [ ! -s "$results/1_2_yosys.v" ]; then
  echo "FAIL no netlist at $results/1_2_yosys.v"
  exit 1
fi

# Cell count from the flow's statistics
stat=$work/flow/reports/asap7/rft_top/base/synth_stat.txt
cells=$(awk '/cells$/ && n == "" {n = $1} END {print n}' "$stat" 2>/dev/null || true)
if [ -z "$cells" ]; then
  echo "FAIL no cell count in $stat"
  exit 1
fi
echo "PASS synthesis of rft_top: $cells cells, $(( $(date +%s) - start )) s, $(cat "$work/synth.time")"
