#!/usr/bin/env bash
# Top-level test of dv/tb against the rft_top netlist of synth_top.sh, in Verilator
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
netlist=${RFT_NETLIST:-$build/netlist/top/flow/results/asap7/rft_top/base/1_2_yosys.v}
cells=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/platforms/asap7/verilog/stdcell
work=$build/netlist/top/test
tests=${RFT_NETLIST_TESTS:-startup 1}
mkdir -p "$work"

if [ ! -f "$netlist" ]; then
  echo "FAIL no netlist at $netlist"
  exit 1
fi
cfg=$(grep -v '^#' "$root/dv/netlist/top_cfg.txt" | tr -d ' \n')

# Verilator runs the netlist with every cell instance replaced by its Liberty function, and
# those functions are first checked against the PDK's own models in Icarus. On the netlist as it
# is, Verilator's module inlining grows faster than linearly with the number of instances in one
# module and had not finished after 37 minutes. Turning inlining off moves the same growth into
# its scope and link passes.
cell_list=$(grep -o -E '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' "$netlist" | sort -u | tr -d ' ')
python3 "$root/dv/netlist/cell_models.py" --check "$work/tb_cells.sv" "$work/cells_check.v" $cell_list
if ! iverilog -g2012 -o "$work/cells.vvp" "$work/tb_cells.sv" "$work/cells_check.v" "$cells"/*RVT*.v \
  2> "$work/cells_compile.log" || ! vvp -n "$work/cells.vvp" > "$work/cells_check.log" 2>&1 \
  || ! grep -q '^PASS cell models' "$work/cells_check.log"; then
  grep -m5 '^FAIL' "$work/cells_check.log" || true
  echo "FAIL cell models; see $work/cells_check.log and $work/cells_compile.log"
  exit 1
fi
grep '^PASS cell models' "$work/cells_check.log"
python3 "$root/dv/netlist/cell_models.py" --expand "$netlist" "$work/rft_top_cells.v.new"

# Testbench build with the netlist in place of the RTL
# Files are replaced only when they change, so that a second run reuses the build
update() {
  if ! cmp -s "$1.new" "$1"; then mv "$1.new" "$1"; else rm "$1.new"; fi
}
{
  echo "\`define RFT_TB_NETLIST"
  echo "\`define RFT_TB_CFG $cfg"
} > "$work/rft_tb_netlist.svh.new"
update "$work/rft_tb_netlist.svh"
update "$work/rft_top_cells.v"
printf '%s\n' "$work/rft_tb_netlist.svh" "$root/rtl/rft_pkg.sv" "$work/rft_top_cells.v" "$root"/syn/macros/*.v \
  > "$work/netlist.f.new"
update "$work/netlist.f"
printf '%s\n' "$tests" > "$work/tests.list"
# The netlist model is compiled without optimisation, because at -O1 its C++ takes far longer
# to build than the test takes to run. CXX_OPT holds make variables for Verilator's generated
# Makefile, so a bare -O0 there would reach make as its output-sync option.
cxx_opt="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
if ! /usr/bin/time -f "peak_kb %M seconds %e" -o "$work/build.time" make -C "$root/dv/tb" build \
  BUILD="$work/tb" FILELIST="$work/netlist.f" JOBS="${JOBS:-2}" CXX_OPT="$cxx_opt" > "$work/build.out" 2>&1; then
  echo "FAIL testbench build; see $work/build.out and $work/tb/build.log"
  exit 1
fi
echo "build $(cat "$work/build.time")"

# Tests
if ! /usr/bin/time -f "peak_kb %M seconds %e" -o "$work/run.time" make -C "$root/dv/tb" run \
  BUILD="$work/tb" FILELIST="$work/netlist.f" CXX_OPT="$cxx_opt" LIST="$work/tests.list" > "$work/run.out" 2>&1; then
  grep -E '^(PASS|FAIL)' "$work/run.out" || tail -5 "$work/run.out"
  echo "FAIL rft_top netlist test; see $work/run.out"
  exit 1
fi
grep -E '^(PASS|WORST)' "$work/run.out"
echo "run $(cat "$work/run.time")"
count=$(grep -c '^PASS' "$work/run.out" || true)
expected=$(grep -cv -e '^#' -e '^$' "$work/tests.list" || true)
if [ "$count" -ne "$expected" ] || [ "$count" -eq 0 ]; then
  echo "FAIL $count of $expected netlist tests passed"
  exit 1
fi
echo "PASS rft_top netlist: $count tests"
