#!/usr/bin/env bash
# Compares the register map printed by the RTL testbench with the one printed from the C header
set -u
build=$1
header=$2
package=$3
source=$(dirname "$0")/header_map.c
passed=0
failed=0

result() {
  if [ "$2" -eq 0 ]; then
    echo "PASS $1"
    passed=$((passed + 1))
  else
    echo "FAIL $1: $3"
    failed=$((failed + 1))
  fi
}

# RTL side, both builds
status=0
for flavor in calendar ratio; do
  "$build/$flavor/Vtb_regs" +verilator+rand+reset+2 +verilator+seed+7 \
    +verilator+coverage+file+"$build/$flavor/coverage.dat" >"$build/$flavor/run.log" 2>&1
  if ! grep -qx DONE "$build/$flavor/run.log" || grep -q '%Error' "$build/$flavor/run.log"; then
    status=1
    grep -m 3 -E '%Error|MISSING' "$build/$flavor/run.log"
  fi
done
grep -hE '^[A-Z_]+[^ ]* 0x[0-9a-f]{8}$' "$build/calendar/run.log" "$build/ratio/run.log" |
  sort -u >"$build/rtl_map.txt"
grep -hvE '^[A-Z_]+[^ ]* 0x[0-9a-f]{8}$|^DONE$|^- ' "$build/calendar/run.log" "$build/ratio/run.log" \
  >"$build/rtl_other.txt"
[ -s "$build/rtl_other.txt" ] && status=1
result regs_rtl_probe $status "the testbench stopped early or printed a line it should not; see $build/*/run.log"

# Header side
"$build/header_map" | sort -u >"$build/header_map.txt"
result regs_header_program "${PIPESTATUS[0]}" "header_map exited with an error"

# Every macro and enumerator of the header is used by header_map.c. The include guard and the
# threshold address helper are checked through the macros that use them.
missing=$(grep -oE '^#define RFT_[A-Z0-9_]+|^  RFT_[A-Z0-9_]+ =' "$header" |
  sed -E 's/^#define //; s/^  //; s/ =$//' |
  grep -vxE 'RFT_REGS_H|RFT_THRESHOLD_REG' |
  while read -r name; do
    grep -qw "$name" "$source" || echo "$name"
  done)
result regs_header_names "$([ -z "$missing" ]; echo $?)" "not used by header_map.c: $(echo $missing)"

# Every register address of the package is printed under its header name
missing=$(grep -oE 'localparam .* RFT_REG_[A-Z0-9_]+' "$package" | grep -oE 'RFT_REG_[A-Z0-9_]+' |
  sed 's/^RFT_REG_/RFT_/' |
  while read -r name; do
    grep -q "^$name " "$build/rtl_map.txt" || echo "$name"
  done)
result regs_package_names "$([ -z "$missing" ]; echo $?)" "not printed by tb_regs.sv: $(echo $missing)"

# Both maps line by line
diff "$build/rtl_map.txt" "$build/header_map.txt" >"$build/map.diff"
status=$?
result regs_map $status "$(grep -c '^[<>]' "$build/map.diff") lines differ (< RTL, > header): $(grep -m 6 '^[<>]' "$build/map.diff" | tr '\n' ' ')"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
