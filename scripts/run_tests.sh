#!/usr/bin/env bash
# Runs every test suite and sums the results; known failures are listed in dv/tests/cases/known_failures.txt
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}
known=$root/dv/tests/cases/known_failures.txt
suites=(dv/model dv/unit/regs dv/unit/book dv/unit/syst dv/tb dv/tb_ratio)
cores=$(nproc)
mkdir -p "$build/logs"

# Suites run side by side. The C++ compile of the two top-level builds is the long pole, so
# they get half the cores each and the unit builds a quarter. The top-level test lists are
# split into shards that run at once from one binary.
half=$(( cores / 2 > 1 ? cores / 2 : 1 ))
quarter=$(( cores / 4 > 1 ? cores / 4 : 1 ))
shards=$half

# With COVERAGE=1 every RTL build carries line, branch and cover-point counters, and the
# testbench files are left out of the line counts by dv/coverage.vlt
verilator=()
if [ "${COVERAGE:-0}" = 1 ]; then
  verilator=(VERILATOR="verilator --coverage-line --coverage-user $root/dv/coverage.vlt")
fi

run_suite() {
  local suite=$1 dir=$2 log=$3
  case $suite in
    dv/tb | dv/tb_ratio)
      local filelist=rtl/rft_calendar.f list=$root/dv/tests/cases/calendar.list
      if [ "$suite" = dv/tb_ratio ]; then
        filelist=rtl/rft_ratio.f
        list=$root/dv/tests/cases/ratio.list
      fi
      local tb=(make -C "$root/dv/tb" BUILD="$dir" FILELIST="$filelist" JOBS="$half" "${verilator[@]}")
      "${tb[@]}" build >"$log" 2>&1 || return
      grep -vE '^\s*(#|$)' "$list" | split -n "r/$shards" - "$dir/shard-"
      for shard in "$dir"/shard-*; do
        "${tb[@]}" -s run LIST="$shard" >"$shard.log" 2>&1 &
      done
      wait
      cat "$dir"/shard-*.log >>"$log"

      # One closing line for the suite, and none if a shard did not close
      if [ "$(grep -cE '^[0-9]+ passed, [0-9]+ failed' "$log")" -eq "$(ls "$dir"/shard-*.log | wc -l)" ]; then
        sed -i -E '/^[0-9]+ passed, [0-9]+ failed/d' "$log"
        echo "$(grep -c '^PASS ' "$log") passed, $(grep -c '^FAIL ' "$log") failed" >>"$log"
      else
        sed -i -E 's/^([0-9]+ passed, [0-9]+ failed)/shard: \1/' "$log"
      fi
      ;;
    *) make -C "$root/$suite" run BUILD="$dir" JOBS="$quarter" "${verilator[@]}" >"$log" 2>&1 ;;
  esac
}

rm -f "$build/logs/coverage.stamp"
digest=$("$root/scripts/source_digest.sh")
start=$(date +%s)
for suite in "${suites[@]}"; do
  name=$(echo "$suite" | tr '/' '_')
  rm -rf "$build/$name"/shard-*
  mkdir -p "$build/$name"
  ( begin=$(date +%s)
    run_suite "$suite" "$build/$name" "$build/logs/$name.log"
    echo $? >"$build/logs/$name.status"
    echo $(( $(date +%s) - begin )) >"$build/logs/$name.time" ) &
done
wait

passed=0
failed=0
known_failed=0
broken=0

for suite in "${suites[@]}"; do
  name=$(echo "$suite" | tr '/' '_')
  log=$build/logs/$name.log
  echo "== $suite ($(cat "$build/logs/$name.time") s)"
  status=$(cat "$build/logs/$name.status")
  if ! grep -Eq '^[0-9]+ passed, [0-9]+ failed' "$log" ||
    { [ "$status" -ne 0 ] && ! grep -q '^FAIL ' "$log"; }; then
    echo "SUITE BROKEN $suite (exit $status, no summary line or no failing test); see $log"
    tail -n 20 "$log"
    broken=$((broken + 1))
    continue
  fi
  while read -r word test rest; do
    case $word in
      PASS) passed=$((passed + 1)); echo "PASS $test $rest" ;;
      FAIL)
        test=${test%:}
        if [ -f "$known" ] && grep -qx "$suite $test" "$known"; then
          known_failed=$((known_failed + 1))
          echo "KNOWN FAIL $test $rest"
        else
          failed=$((failed + 1))
          echo "FAIL $test $rest"
        fi
        ;;
    esac
  done < <(grep -E '^(PASS|FAIL) ' "$log")
done

# The coverage data of this run is marked with the sources it was taken from, so that
# make coverage can report on it instead of running every suite again
if [ "${COVERAGE:-0}" = 1 ]; then
  echo "$digest $failed $broken" >"$build/logs/coverage.stamp"
fi

echo "$(( $(date +%s) - start )) s on $cores cores"
echo "known failures: $known_failed, broken suites: $broken"
echo "$passed passed, $((failed + broken)) failed"
[ $failed -eq 0 ] && [ $broken -eq 0 ]
