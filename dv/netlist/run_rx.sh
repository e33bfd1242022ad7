#!/usr/bin/env bash
# Gate-level test of the rft_rx netlist of a layout run (scripts/pnr.sh rft_rx) in Icarus
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
netlist=${RFT_NETLIST:-$build/pnr/rft_rx/results/asap7/rft_rx/base/1_2_yosys.v}
cells=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/platforms/asap7/verilog/stdcell
work=$build/netlist/rx
mkdir -p "$work"

if [ ! -f "$netlist" ]; then
  echo "FAIL no netlist at $netlist"
  exit 1
fi
python3 "$root/dv/netlist/rx_frames.py" "$work"

# The cell models use specify features that Icarus does not support; it warns and carries on
iverilog -g2012 -DRFT_NETLIST_DIR="\"$work\"" -o "$work/sim" "$root/dv/netlist/tb_rx.sv" "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" 2> "$work/compile.log" || {
  echo "FAIL compile; see $work/compile.log"
  exit 1
}
vvp -n "$work/sim" | tee "$work/sim.log"
grep -q '^PASS rft_rx netlist' "$work/sim.log"
