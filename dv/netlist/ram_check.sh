#!/usr/bin/env bash
# The macro RAM wrapper against the behavioural RAM in Icarus, on several shapes
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${BUILD:-$root/build}/netlist/ram
mkdir -p "$work"
status=0
for shape in 256x100 64x130 32x200 16x20 1024x29 128x64 46x64 200x720; do
  depth=${shape%x*}
  width=${shape#*x}
  for model in behavioural macro; do
    if [ $model = behavioural ]; then
      sources=("$root/rtl/common/rft_ram_1r1w.sv")
    else
      sources=("$root/syn/rft_ram_1r1w_macro.sv" "$root"/syn/macros/*.v)
    fi
    iverilog -g2012 -DSYNTHESIS -o "$work/$model" -P tb_ram.DEPTH="$depth" -P tb_ram.WIDTH="$width" \
      "$root/dv/netlist/tb_ram.sv" "${sources[@]}"
    vvp -n "$work/$model" > "$work/$shape.$model.txt"
  done
  lines=$(wc -l < "$work/$shape.macro.txt")
  if [ "$lines" -lt 4000 ] || ! cmp -s "$work/$shape.behavioural.txt" "$work/$shape.macro.txt"; then
    echo "FAIL ram $shape"
    status=1
  else
    echo "PASS ram $shape"
  fi
done
exit $status
