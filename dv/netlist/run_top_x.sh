#!/usr/bin/env bash
# rft_top netlist of synth_top.sh in Icarus from unknown state: control outputs after reset
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
netlist=${RFT_NETLIST:-$build/netlist/top/flow/results/asap7/rft_top/base/1_2_yosys.v}
cells=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/platforms/asap7/verilog/stdcell
work=$build/netlist/top/x
mkdir -p "$work"

if [ ! -f "$netlist" ]; then
  echo "FAIL no netlist at $netlist"
  exit 1
fi

# The cell models use specify features that Icarus does not support; it warns and carries on
if ! /usr/bin/time -f "peak_kb %M seconds %e" -o "$work/compile.time" iverilog -g2012 -o "$work/sim" \
  "$root/dv/netlist/tb_top_x.sv" "$netlist" "$cells"/*RVT*.v "$cells/empty.v" "$root"/syn/macros/*.v \
  2> "$work/compile.log"; then
  echo "FAIL compile; see $work/compile.log"
  exit 1
fi
echo "compile $(cat "$work/compile.time")"

status=0
/usr/bin/time -f "peak_kb %M seconds %e" -o "$work/sim.time" vvp -n "$work/sim" > "$work/sim.log" 2>&1 || status=$?
cat "$work/sim.log"
echo "simulation $(cat "$work/sim.time")"
if [ "$status" -ne 0 ] || ! grep -q '^PASS rft_top netlist' "$work/sim.log" || grep -q '^FAIL' "$work/sim.log"; then
  echo "FAIL rft_top netlist from unknown state"
  exit 1
fi
