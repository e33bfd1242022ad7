#!/usr/bin/env bash
# make synth: full-size synthesis on ASAP7 of every unit of the calendar build, of the units that
# differ in the ratio build, and of rft_top in both builds, with slow-corner timing
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}/synth
platform=${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}/platforms/asap7
units=${RFT_UNITS:-rft_rx rft_rx_snap rft_arb rft_book rft_recov rft_syst rft_dec rft_csr rft_top
  rft_book_ratio rft_syst_ratio rft_dec_ratio rft_csr_ratio rft_top_ratio}
mkdir -p "$build/lib"

for group in AO INVBUF OA SEQ SIMPLE; do
  src=$(ls "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib* | head -n 1)
  case $src in
    *.gz) gunzip -c "$src" > "$build/lib/$(basename "${src%.gz}")" ;;
    *) cp "$src" "$build/lib/" ;;
  esac
done

# File lists of both builds. A unit named with the suffix _ratio is read from the ratio list.
for list in calendar ratio; do
  grep -v 'rtl/common/rft_ram_1r1w.sv' "$root/rtl/rft_$list.f" \
    | sed "s#^rtl/#$root/rtl/#" > "$build/synth_$list.f"
  echo "$root/syn/rft_ram_1r1w_macro.sv" >> "$build/synth_$list.f"
done

macro_libs=$(ls "$platform"/lib/NLDM/fakeregfile_*.lib | tr '\n' ' ')
export RFT_MACRO_LIBS=$macro_libs

# Unit instances of rft_top and the netlist of each. rft_top is timed with these netlists, so it
# runs after them. rft_rx, rft_arb and rft_recov use none of the fields in which the two builds
# differ (legs, ratio_build and book_copies), so the ratio top takes their calendar netlists.
instances_rft_top="u_rx_a=rft_rx u_rx_b=rft_rx u_rx_s=rft_rx_snap u_arb=rft_arb u_book=rft_book
  u_recov=rft_recov u_syst=rft_syst u_dec=rft_dec u_csr=rft_csr"
instances_rft_top_ratio="u_rx_a=rft_rx u_rx_b=rft_rx u_rx_s=rft_rx_snap u_arb=rft_arb
  u_book=rft_book_ratio u_recov=rft_recov u_syst=rft_syst_ratio u_dec=rft_dec_ratio u_csr=rft_csr_ratio"

status=0
printf '%-14s %10s %12s %10s %10s %10s %12s %s\n' unit cells area_um2 wns_ps peak_mb seconds boundary_ps \
  boundary_path > "$build/summary.txt"
done_units=" "
for unit in $units; do
  export RFT_SDC=$root/syn/rft.sdc RFT_SYNTH_DIR=$build RFT_LIB_DIR=$build/lib RFT_TOP=$unit
  case $unit in
    *_ratio) export RFT_FILELIST=$build/synth_ratio.f ;;
    *) export RFT_FILELIST=$build/synth_calendar.f ;;
  esac
  top=0
  case $unit in
    rft_top | rft_top_ratio)
      top=1
      instances=instances_$unit
      export RFT_INSTANCES=${!instances}
      ;;
  esac
  if [ $top = 1 ]; then
    missing=$(for pair in $RFT_INSTANCES; do
      case $done_units in *" ${pair#*=} "*) ;; *) echo "${pair#*=}" ;; esac
    done | sort -u | tr '\n' ' ')
    if [ -n "$missing" ]; then
      echo "$unit needs the netlists of this run for: $missing"
      status=1
      continue
    fi
  fi
  start=$(date +%s)
  if ! TMPDIR=/tmp /usr/bin/time -f %M -o "$build/$unit.yosys.peak" \
    yosys -q -l "$build/$unit.yosys.log" -c "$root/syn/synth.tcl"; then
    echo "synthesis of $unit failed; see $build/$unit.yosys.log"
    status=1
    continue
  fi
  if /usr/bin/time -f %M -o "$build/$unit.sta.peak" openroad -no_splash -exit "$root/syn/sta.tcl" \
    > "$build/$unit.timing.txt" 2>&1; then
    done_units="$done_units$unit "
  else
    status=1
  fi
  seconds=$(( $(date +%s) - start ))
  peak_mb=$(cat "$build/$unit.yosys.peak" "$build/$unit.sta.peak" | sort -n | tail -n 1 | awk '{print int($1 / 1024)}')
  cells=$(awk '/cells$/ {n = $1} END {print n}' "$build/$unit.stat")
  area=$(awk '/Chip area/ {a = $NF} END {print a}' "$build/$unit.stat")
  # The top's own statistics count each unit as one cell of no area
  if [ $top = 1 ]; then
    cells=$(awk '/^cells / {print $2}' "$build/$unit.timing.txt")
    for pair in $RFT_INSTANCES; do
      area=$(awk -v sum="$area" '/Chip area/ {a = $NF} END {print sum + a}' "$build/${pair#*=}.stat")
    done
  fi
  wns=$(awk '/^wns/ {w = $NF} END {print w}' "$build/$unit.timing.txt")
  # Worst of the two boundary paths, as slack, start and end
  boundary=$(awk '/^boundary paths/ {on = 1} /^crossing into/ {on = 0} !on {next}
    /^Startpoint:/ {start = $2} /^Endpoint:/ {end = $2}
    / slack / {if (b == "" || $1 + 0 < b + 0) {b = $1; path = start ">" end}}
    END {print b, path}' "$build/$unit.timing.txt")
  if [ -z "$wns" ] || [ -z "$cells" ]; then
    echo "no timing or cell count for $unit"
    status=1
  fi
  printf '%-14s %10s %12s %10s %10s %10s %12s %s\n' "$unit" "$cells" "$area" "$wns" "$peak_mb" "$seconds" \
    $boundary >> "$build/summary.txt"
  if [ $top = 1 ]; then
    crossing=$(awk '/^unit crossing path/ {on = 1} !on {next}
      /^Startpoint:/ {start = $2} /^Endpoint:/ {end = $2} / slack / {print $1, start ">" end; exit}' \
      "$build/$unit.timing.txt")
    if [ -z "$crossing" ]; then
      echo "no unit crossing path for $unit"
      status=1
    fi
    echo "$unit unit crossing path: $crossing" >> "$build/summary.txt"
  fi
done
cat "$build/summary.txt"
exit $status
