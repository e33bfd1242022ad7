#!/usr/bin/env bash
# make synth: full-size synthesis of every unit of the calendar build on ASAP7 and slow-corner timing
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}/synth
platform=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/platforms/asap7
units=${RFT_UNITS:-rft_rx rft_arb rft_book rft_recov rft_syst rft_dec rft_csr}
mkdir -p "$build/lib"

for group in AO INVBUF OA SEQ SIMPLE; do
  src=$(ls "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib* | head -n 1)
  case $src in
    *.gz) gunzip -c "$src" > "$build/lib/$(basename "${src%.gz}")" ;;
    *) cp "$src" "$build/lib/" ;;
  esac
done

grep -v 'rtl/common/rft_ram_1r1w.sv' "$root/rtl/rft_calendar.f" | grep -v 'rtl/rft_top.sv' \
  | sed "s#^rtl/#$root/rtl/#" > "$build/synth.f"
echo "$root/syn/rft_ram_1r1w_macro.sv" >> "$build/synth.f"

macro_libs=$(ls "$platform"/lib/NLDM/fakeregfile_*.lib | tr '\n' ' ')
export RFT_MACRO_LIBS=$macro_libs

status=0
printf '%-10s %10s %12s %10s\n' unit cells area_um2 wns_ps > "$build/summary.txt"
for unit in $units; do
  export RFT_SDC=$root/syn/rft.sdc RFT_SYNTH_DIR=$build RFT_LIB_DIR=$build/lib RFT_FILELIST=$build/synth.f RFT_TOP=$unit
  if ! TMPDIR=/tmp yosys -q -l "$build/$unit.yosys.log" -c "$root/syn/synth.tcl"; then
    echo "synthesis of $unit failed; see $build/$unit.yosys.log"
    status=1
    continue
  fi
  openroad -no_splash -exit "$root/syn/sta.tcl" > "$build/$unit.timing.txt" 2>&1 || status=1
  cells=$(awk '/cells$/ {n = $1} END {print n}' "$build/$unit.stat")
  area=$(awk '/Chip area/ {a = $NF} END {print a}' "$build/$unit.stat")
  wns=$(awk '/^wns/ {w = $NF} END {print w}' "$build/$unit.timing.txt")
  if [ -z "$wns" ] || [ -z "$cells" ]; then
    echo "no timing or cell count for $unit"
    status=1
  fi
  printf '%-10s %10s %12s %10s\n' "$unit" "$cells" "$area" "$wns" >> "$build/summary.txt"
done
cat "$build/summary.txt"
exit $status
