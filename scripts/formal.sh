#!/usr/bin/env bash
# Runs every SymbiYosys proof and the same properties bound into the testbenches
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}/formal
rtl=$root/rtl
slots=${FORMAL_JOBS:-${JOBS:-$(nproc)}}
export TMPDIR=${TMPDIR:-/tmp}
mkdir -p "$build"

for tool in sby yosys yosys-abc yices-smt2 bitwuzla verilator; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL missing tool: $tool"
    exit 1
  fi
done

# Engine and depth of a proof, read back from its resolved configuration
describe_proof() {
  local config=$1 engine mode depth
  engine=$(sed -n '/^\[engines\]/,/^\[/{/^[a-z]/p}' <<<"$config" | head -n 1)
  mode=$(sed -n 's/^mode *//p' <<<"$config")
  depth=$(sed -n 's/^depth *//p' <<<"$config")
  case "$mode:$engine" in
    prove:smtbmc*) echo "$engine, k-induction at depth ${depth:-20}" ;;
    prove:abc\ pdr) echo "$engine, unbounded" ;;
    bmc:*) echo "$engine, bounded to depth ${depth:-20}" ;;
    cover:*) echo "$engine, cover within depth ${depth:-20}" ;;
    *) echo "$engine, $mode" ;;
  esac
}

# The .sby file holds the time limit, and reaching it is a failure. The outer limit
# only catches a hung tool.
run_proof() {
  local folder=$1 file=$2 task=${3:-}
  local name=$file${task:+_$task}
  local log=$build/$name.log config limit start seconds status
  config=$(cd "$root/formal/$folder" && sby --dumpcfg "$file.sby" $task 2>&1)
  limit=$(sed -n 's/^timeout *//p' <<<"$config")
  if [ -z "$limit" ]; then
    echo "FAIL $name (no timeout in its .sby file)"
    return
  fi
  start=$(date +%s)
  (cd "$root/formal/$folder" && timeout $((limit + 120)) sby -f -d "$build/$name" "$file.sby" $task) \
    >"$log" 2>&1
  seconds=$(($(date +%s) - start))
  status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)
  if [ "$status" = PASS ] && grep -q "DONE (PASS, rc=0)" "$log"; then
    echo "PASS $name ($(describe_proof "$config"), ${seconds} s)"
  else
    echo "FAIL $name (${status:-no result}, $(describe_proof "$config"), ${seconds} s); see $log"
  fi
}

# Simulation of the same properties with the checkers bound into the unit testbenches
book_files=(rft_pkg.sv book/rft_book_pkg.sv common/rft_ram_1r1w.sv common/rft_fifo.sv
  common/rft_inst_table.sv common/rft_secded_enc.sv common/rft_secded_dec.sv book/rft_book_ops.sv
  book/rft_book_row_enc.sv book/rft_book_row_dec.sv book/rft_book_copy.sv book/rft_book_journal.sv
  book/rft_book_journal_scan.sv book/rft_book_journal_tags.sv book/rft_book_journal_walk.sv
  book/rft_book_journal_bad.sv book/rft_book_journal_retire.sv book/rft_book_mirror.sv
  book/rft_book_errors.sv book/rft_book_tob.sv book/rft_book_kept.sv book/rft_book_update.sv
  book/rft_book.sv)
syst_files=(rft_pkg.sv common/rft_inst_table.sv syst/rft_syst_sched.sv syst/rft_syst_fetch.sv
  syst/rft_syst_walk.sv syst/rft_syst_merge.sv syst/rft_syst_norm.sv syst/rft_syst.sv)
book_list=$(printf "$rtl/%s " "${book_files[@]}")
syst_list=$(printf "$rtl/%s " "${syst_files[@]}")
book_checkers="$root/formal/book_ops/rft_book_ops_check.sv $root/formal/secded/rft_secded_check.sv \
$root/formal/arb_journal/rft_spec_tag_check.sv $root/formal/bind/rft_book_bind.sv"
syst_checkers="$root/formal/common/rft_order_check_pkg.sv \
$root/formal/syst_walk/rft_syst_walk_check.sv $root/formal/syst_walk/rft_syst_cons_check.sv \
$root/formal/syst_stale/rft_syst_stale_check.sv $root/formal/bind/rft_syst_bind.sv"

run_sva() {
  local name=$1 top=$2 tb=$3 files=$4 checkers=$5 defines=${6:-}
  local dir=$build/$name log=$build/$name.log start
  start=$(date +%s)
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  if ! timeout 1200 verilator --binary --timing --assert -fno-dfg -Wno-fatal -Wno-lint -Wno-style \
    -Wno-WIDTHCONCAT -j 2 --build-jobs 2 --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 -f $root/scripts/tb_cold.mk" \
    $defines -Mdir "$dir" --top-module "$top" $files $checkers "$root/$tb" >"$log" 2>&1; then
    echo "FAIL $name (build); see $log"
    return
  fi
  timeout 1200 "$dir/V$top" +verilator+rand+reset+2 +verilator+seed+7 >>"$log" 2>&1
  if grep -E '%Error' "$log" | grep -q '_check'; then
    echo "FAIL $name ($(grep -E '%Error' "$log" | grep '_check' | head -n 1))"
  elif ! grep -Eq '^[0-9]+ passed, [0-9]+ failed' "$log"; then
    echo "FAIL $name (testbench stopped early); see $log"
  else
    echo "PASS $name ($(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1) in the testbench," \
      "$(($(date +%s) - start)) s)"
  fi
}

sva_book() {
  run_sva sva_book tb_book dv/unit/book/tb_book.sv "$book_list" "$book_checkers"
}

sva_syst_calendar() {
  run_sva sva_syst_calendar tb_syst dv/unit/syst/tb_syst.sv "$syst_list" "$syst_checkers"
}

sva_syst_ratio() {
  run_sva sva_syst_ratio tb_syst dv/unit/syst/tb_syst.sv "$syst_list" "$syst_checkers" -DRFT_RATIO
}

# Top-level testbench with the port and order checkers bound in, through its own Makefile.
# A test's own verdict is not counted here, only the bound checkers and a completed run.
run_sva_top() {
  local top_build=$build/sva_top start
  start=$(date +%s)
  mkdir -p "$top_build"
  {
    cat "$rtl/rft_calendar.f"
    echo formal/rx_ports/rft_ready_check.sv
    echo formal/csr_axil/rft_axil_check.sv
    echo formal/dec_ports/rft_stream_check.sv
    echo formal/dec_ports/rft_reqrsp_check.sv
    echo formal/arb_order/rft_arb_order_check.sv
    echo formal/arb_order/rft_arb_chain_check.sv
    echo formal/bind/rft_top_bind.sv
  } >"$top_build/files.f"
  printf '%s 1\n' first_cycle reset_mid backpressure random ab_dup bad_frame seq_wrap journal_full \
    tag_reuse >"$top_build/tests.list"
  local tb=(make -C "$root/dv/tb" FILELIST="${top_build#"$root"/}/files.f" BUILD="$top_build" JOBS=2)
  timeout 1800 "${tb[@]}" build >"$build/sva_top.log" 2>&1
  if [ ! -x "$top_build/obj/Vrft_tb_top" ] || grep -q '%Error' "$top_build/build.log"; then
    echo "FAIL sva_top (build); see $top_build/build.log"
    return
  fi

  # Two tests at a time, the two cores that this job holds
  while read -r test seed; do
    echo "$test $seed" >"$top_build/$test.list"
    timeout 1800 "${tb[@]}" -s run LIST="$top_build/$test.list" >>"$build/sva_top.log" 2>&1 &
    [ "$(jobs -rp | wc -l)" -ge 2 ] && wait -n
  done <"$top_build/tests.list"
  wait
  while read -r test seed; do
    log=$top_build/$test-$seed.log
    if grep -E '%Error' "$log" | grep -q '_check'; then
      echo "FAIL sva_top_$test ($(grep -E '%Error' "$log" | grep '_check' | head -n 1))"
    elif ! grep -Eq "^(PASS|FAIL) $test" "$log"; then
      echo "FAIL sva_top_$test (testbench stopped early); see $log"
    else
      echo "PASS sva_top_$test (test verdict: $(grep -Eo "^(PASS|FAIL) $test" "$log" | head -n 1 |
        cut -d' ' -f1), $(($(date +%s) - start)) s with the build)"
    fi
  done <"$top_build/tests.list"
}

# Every run with the cores it keeps busy. An smtbmc proof runs its base case and its
# induction side by side, and a Verilator build uses two jobs. The runs start longest first,
# the top-level build and its tests, the three journal runs and secded, then the unit builds.
jobs=(
  "2 run_sva_top"
  "1 run_proof arb_journal arb_journal order"
  "1 run_proof arb_journal arb_journal tags"
  "1 run_proof arb_journal arb_journal reach"
  "2 run_proof secded secded"
  "2 sva_syst_ratio"
  "2 sva_syst_calendar"
  "2 sva_book"
  "2 run_proof syst_walk syst_walk ratio_bid"
  "2 run_proof syst_walk syst_walk ratio_ask"
  "1 run_proof dec_ports dec_ports"
  "2 run_proof syst_walk syst_walk calendar_ask"
  "2 run_proof syst_walk syst_walk calendar_bid"
  "2 run_proof syst_stale syst_stale calendar"
  "2 run_proof syst_stale syst_stale ratio"
  "1 run_proof csr_axil csr_axil"
  "2 run_proof book_ops book_ops"
  "1 run_proof arb_order arb_order"
  "1 run_proof rx_ports rx_ports"
)

# Start the first waiting job whose cores fit, in list order. A one-core job may pass a
# two-core one that does not fit yet, so that no core idles behind the long journal proof.
results=$build/results
rm -rf "$results"
mkdir -p "$results"
declare -A weight_of
busy=0
started=$(date +%s)
waiting=("${!jobs[@]}")
while [ ${#waiting[@]} -gt 0 ]; do
  left=()
  for index in "${waiting[@]}"; do
    weight=${jobs[$index]%% *}
    command=${jobs[$index]#* }
    if [ $busy -eq 0 ] || [ $((busy + weight)) -le "$slots" ]; then
      # shellcheck disable=SC2086
      $command >"$results/$(printf '%02d' "$index")" &
      weight_of[$!]=$weight
      busy=$((busy + weight))
    else
      left+=("$index")
    fi
  done
  waiting=("${left[@]}")
  if [ ${#waiting[@]} -gt 0 ]; then
    wait -n -p done_pid
    busy=$((busy - weight_of[$done_pid]))
  fi
done
wait

cat "$results"/* | tee "$build/results.txt"
passed=$(grep -c '^PASS' "$build/results.txt")
failed=$(grep -c '^FAIL' "$build/results.txt")
echo "$passed passed, $failed failed in $(($(date +%s) - started)) s"
[ "$failed" -eq 0 ]
