#!/usr/bin/env bash
# Layout of one rft unit with OpenROAD-flow-scripts: [RFT_BUILD=ratio] pnr.sh UNIT [synth|place|finish]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?usage: pnr.sh UNIT [synth|place|finish]}
stage=${2:-finish}
flow=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}
rft_build=${RFT_BUILD:-calendar}
case $rft_build in
  calendar) work=${BUILD:-$root/build}/pnr/$unit ;;
  ratio) work=${BUILD:-$root/build}/pnr/$unit-ratio ;;
  *) echo "unknown build $rft_build" >&2; exit 2 ;;
esac
results=$work/results/asap7/$unit/base

# Steps after synthesis run without the flow's dependency check, which would synthesize again
# for the new die size
case $stage in
  synth) steps="" ;;
  place) steps="do-floorplan do-place do-3_6_place_repair_timing" ;;
  finish) steps="do-floorplan do-place do-cts do-route do-finish" ;;
  *) echo "unknown stage $stage" >&2; exit 2 ;;
esac

flow_make() {
  TMPDIR=/tmp make -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" RFT_UNIT="$unit" \
    RFT_BUILD="$rft_build" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-4}" "$@" >> "$work/flow.log" 2>&1
}

# Every run starts from an empty work folder, so that no report of an earlier run is read
rm -rf "$work"
mkdir -p "$work"
: > "$work/flow.log"
start=$(date +%s)
if ! flow_make synth; then
  echo "synthesis of $unit failed; see $work/flow.log" >&2
  exit 1
fi

# A unit past this size does not fit the machine's memory in detailed routing, so it must have a
# reduced configuration in syn/config.mk before its layout runs
cells=$(awk '/ cells$/ {print $1; exit}' "$work/reports/asap7/$unit/base/synth_stat.txt")
if ! [[ $cells =~ ^[0-9]+$ ]] || [ "$cells" -gt 40000 ]; then
  echo "$unit has ${cells:-an unknown number of} cells after synthesis, limit 40000; see syn/config.mk" >&2
  exit 1
fi
echo "$unit: $cells cells after synthesis"
if [ "$stage" = synth ]; then
  exit 0
fi

# Die size
# The die is sized for the pins as well as for the cells, because some units have over a
# thousand ports. Pins go 1 track apart on two layers each way.
read -r pins area < <(python3 - "$results/1_2_yosys.v" "$work/reports/asap7/$unit/base/synth_stat.txt" <<'PY'
import re, sys
netlist = open(sys.argv[1]).read()
header = netlist[:netlist.index('endmodule')]
pins = 0
for high, low in re.findall(r'^\s*(?:input|output)\s+(?:\[(\d+):(\d+)\])?', header, re.M):
    pins += abs(int(high) - int(low)) + 1 if high else 1
area = max(float(a) for a in re.findall(r'Chip area[^:]*:\s*([\d.]+)', open(sys.argv[2]).read()))
print(pins, area)
PY
)
# rft_recov's input buffers did not fit beside its 2,082 pins at a 4 um margin (DPL-0036 on eight
# of them), so it gets a wider ring
# The macro placer of rft_dec works inside the 12 um macro ring of syn/config.mk, and with its 29
# ladder RAM macros (ratio build) its instances filled 70 % of that area against the placer's
# 60 % target (MPL-0065), so its die gets the ring back on each side.
margin=4
[ "$unit" = rft_recov ] && margin=12
[ "$unit" = rft_dec ] && margin=28
# rft_book's RAMs of 16 rows sit on register-file macros of 32 (44 macros, 52 in the ratio
# build), and at 40 % the macro placer found no place for them and the cells inside the macro
# ring (MPL-0040), so its die is sized for 25 %
utilization=0.4
[ "$unit" = rft_book ] && utilization=0.25
side=$(python3 -c "import math; print(math.ceil(max($pins / 100, math.sqrt($area / $utilization)) + $margin))")
echo "$unit: $pins pins, $area um2 after synthesis, die $side um square" | tee "$work/die.txt"

# shellcheck disable=SC2086
if ! flow_make DIE_AREA="0 0 $side $side" CORE_AREA="2 2 $((side - 2)) $((side - 2))" $steps; then
  echo "flow of $unit stopped before $stage; see $work/flow.log" >&2
  exit 1
fi
seconds=$(( $(date +%s) - start ))

# Summary of the stage
report=$work/report/$stage
mkdir -p "$report"
if ! flow_make run RUN_SCRIPT="$root/syn/report.tcl" RFT_STAGE="$stage" RFT_REPORT_DIR="$report"; then
  echo "report of $unit after $stage failed; see $work/flow.log" >&2
  exit 1
fi
echo "seconds $seconds" >> "$report/summary.txt"
cat "$report/summary.txt"

# Pass or fail
# Placement is judged on setup at WC only, because hold is repaired after clock tree synthesis.
# A value that is missing or not a number fails, as does any failing endpoint at either corner.
number='^-?[0-9]+(\.[0-9]+)?$'
count='^[0-9]+$'
value_of() {
  awk -v key="$1" '$1 == key {print $2}' "$report/summary.txt"
}
if [ "$stage" = place ]; then
  checks="setup_WC_slack"
  counts=""
else
  checks="setup_WC_slack setup_BC_slack hold_WC_slack hold_BC_slack"
  counts="setup_failing_endpoints hold_failing_endpoints unrouted_nets route_drc"
fi
status=0
for key in $checks; do
  value=$(value_of "$key")
  if ! [[ $value =~ $number ]] || awk -v v="$value" 'BEGIN {exit !(v < 0)}'; then
    echo "$unit after $stage: $key ${value:-missing}" >&2
    status=1
  fi
done
for key in $counts; do
  value=$(value_of "$key")
  if ! [[ $value =~ $count ]] || [ "$value" -ne 0 ]; then
    echo "$unit after $stage: $key ${value:-missing}" >&2
    status=1
  fi
done
exit $status
