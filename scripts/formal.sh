#!/usr/bin/env bash
# Runs every SymbiYosys proof and the same properties bound into the unit testbenches
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}/formal
rtl=$root/rtl
mkdir -p "$build"

# Folder, .sby file and task of every proof
# The long ones go first, so that the short ones share the other slot
proofs=(
  "syst_walk syst_walk ratio_bid"
  "syst_walk syst_walk ratio_ask"
  "syst_walk syst_walk calendar_bid"
  "syst_walk syst_walk calendar_ask"
  "book_ops book_ops"
  "secded secded"
  "csr_axil csr_axil"
  "dec_ports dec_ports"
  "arb_order arb_order"
)

run_proof() {
  local folder=$1 file=$2 task=${3:-}
  local name=$file${task:+_$task}
  (cd "$root/formal/$folder" && timeout 3600 sby -f -d "$build/$name" "$file.sby" $task) \
    >"$build/$name.log" 2>&1
  if grep -q "DONE (PASS, rc=0)" "$build/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name ($(grep -o 'DONE ([A-Z]*' "$build/$name.log" | tail -n 1 | cut -c7-)); see $build/$name.log"
  fi
}

# Simulation of the same properties: the unit testbench runs with the checkers bound in
book_files=(rft_pkg.sv book/rft_book_pkg.sv common/rft_ram_1r1w.sv common/rft_fifo.sv
  common/rft_secded_enc.sv common/rft_secded_dec.sv book/rft_book_ops.sv book/rft_book_row_enc.sv
  book/rft_book_row_dec.sv book/rft_book_copy.sv book/rft_book_journal.sv book/rft_book_mirror.sv
  book/rft_book_errors.sv book/rft_book_tob.sv book/rft_book.sv)
syst_files=(rft_pkg.sv syst/rft_syst_sched.sv syst/rft_syst_fetch.sv syst/rft_syst_walk.sv
  syst/rft_syst_merge.sv syst/rft_syst_norm.sv syst/rft_syst.sv)

run_sva() {
  local name=$1 top=$2 tb=$3 files=$4 checkers=$5 defines=${6:-}
  local dir=$build/$name log=$build/$name.log
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-WIDTHCONCAT \
    -j 2 --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" $defines \
    -Mdir "$dir" --top-module "$top" $files $checkers "$root/$tb" >"$log" 2>&1; then
    echo "FAIL $name (build); see $log"
    return
  fi
  "$dir/V$top" +verilator+rand+reset+2 +verilator+seed+7 >>"$log" 2>&1
  if grep -E '%Error' "$log" | grep -q '_check'; then
    echo "FAIL $name ($(grep -E '%Error' "$log" | grep '_check' | head -n 1))"
  elif ! grep -Eq '^[0-9]+ passed, [0-9]+ failed' "$log"; then
    echo "FAIL $name (testbench stopped early); see $log"
  else
    echo "PASS $name ($(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1) in the testbench)"
  fi
}

results=$build/results.txt
: >"$results"

# Two jobs at a time
running=0
for proof in "${proofs[@]}"; do
  # shellcheck disable=SC2086
  run_proof $proof >>"$results" &
  running=$((running + 1))
  if [ $running -ge 2 ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

book_list=$(printf "$rtl/%s " "${book_files[@]}")
syst_list=$(printf "$rtl/%s " "${syst_files[@]}")
run_sva sva_book tb_book dv/unit/book/tb_book.sv "$book_list" \
  "$root/formal/book_ops/rft_book_ops_check.sv $root/formal/secded/rft_secded_check.sv $root/formal/bind/rft_book_bind.sv" \
  >>"$results"
syst_checkers="$root/formal/common/rft_order_check_pkg.sv $root/formal/syst_walk/rft_syst_walk_check.sv $root/formal/syst_walk/rft_syst_cons_check.sv $root/formal/bind/rft_syst_bind.sv"
run_sva sva_syst_calendar tb_syst dv/unit/syst/tb_syst.sv "$syst_list" "$syst_checkers" >>"$results"
run_sva sva_syst_ratio tb_syst dv/unit/syst/tb_syst.sv "$syst_list" "$syst_checkers" -DRFT_RATIO >>"$results"

# Top-level testbench with the port and order checkers bound in, through its own Makefile.
# A test's own verdict is not counted here, only the bound checkers and a completed run.
top_build=$build/sva_top
mkdir -p "$top_build"
{
  cat "$rtl/rft_calendar.f"
  echo formal/csr_axil/rft_axil_check.sv
  echo formal/dec_ports/rft_stream_check.sv
  echo formal/dec_ports/rft_reqrsp_check.sv
  echo formal/arb_order/rft_arb_order_check.sv
  echo formal/bind/rft_top_bind.sv
} >"$top_build/files.f"
printf '%s 1\n' first_cycle reset_mid backpressure random >"$top_build/tests.list"
make -C "$root/dv/tb" run FILELIST="${top_build#"$root"/}/files.f" BUILD="$top_build" \
  LIST="$top_build/tests.list" >"$build/sva_top.log" 2>&1
if [ ! -x "$top_build/obj/Vrft_tb_top" ] || grep -q '%Error' "$top_build/build.log"; then
  echo "FAIL sva_top (build); see $top_build/build.log" >>"$results"
else
  while read -r test seed; do
    log=$top_build/$test-$seed.log
    if grep -E '%Error' "$log" | grep -q '_check'; then
      echo "FAIL sva_top_$test ($(grep -E '%Error' "$log" | grep '_check' | head -n 1))"
    elif ! grep -Eq "^(PASS|FAIL) $test" "$log"; then
      echo "FAIL sva_top_$test (testbench stopped early); see $log"
    else
      echo "PASS sva_top_$test (test verdict: $(grep -Eo "^(PASS|FAIL) $test" "$log" | head -n 1 | cut -d' ' -f1))"
    fi
  done <"$top_build/tests.list" >>"$results"
fi

cat "$results"
passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
