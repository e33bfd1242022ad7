#!/usr/bin/env bash
# Runs every test suite and sums the results; known failures are listed in dv/tests/cases/known_failures.txt
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}
known=$root/dv/tests/cases/known_failures.txt
suites=(dv/model dv/unit/regs dv/unit/book dv/unit/syst dv/tb dv/tb_ratio dv/tb_reduced)
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/logs"

# Every suite builds at once, the two top-level builds with half of the jobs each and the
# unit builds with a quarter
half=$(( jobs / 2 > 1 ? jobs / 2 : 1 ))
quarter=$(( jobs / 4 > 1 ? jobs / 4 : 1 ))

# With COVERAGE=1 every RTL build carries line, branch and cover-point counters, and the
# testbench files are left out of the line counts by dv/coverage.vlt
verilator=()
if [ "${COVERAGE:-0}" = 1 ]; then
  verilator=(VERILATOR="verilator --coverage-line --coverage-user $root/dv/coverage.vlt")
fi

# The longest top-level tests (17 s to 35 s of CPU each) start first, so that none of them is
# left to run alone at the end
first='^(fault_mix|random_long|stress_long|random_faults|start_race|ratio_random) '

top_make() {
  local suite=$1 dir=$2
  local filelist=rtl/rft_calendar.f
  [ "$suite" = dv/tb_ratio ] && filelist=rtl/rft_ratio.f
  [ "$suite" = dv/tb_reduced ] && filelist=rtl/rft_reduced.f
  make -C "$root/dv/tb" BUILD="$dir" FILELIST="$filelist" "${verilator[@]}" "${@:3}"
}

top_list() {
  local list=$root/dv/tests/cases/calendar.list
  [ "$1" = dv/tb_ratio ] && list=$root/dv/tests/cases/ratio.list
  [ "$1" = dv/tb_reduced ] && list=$root/dv/tests/cases/reduced.list
  grep -vE '^\s*(#|$)' "$list"
}

rm -f "$build/logs/coverage.stamp"
digest=$("$root/scripts/source_digest.sh")
start=$(date +%s)
top=()
for suite in "${suites[@]}"; do
  name=$(echo "$suite" | tr '/' '_')
  dir=$build/$name
  rm -rf "$dir/runs" "$build/logs/$name".*
  mkdir -p "$dir"
  case $suite in
    dv/tb | dv/tb_ratio | dv/tb_reduced)
      top+=("$suite")
      ( top_make "$suite" "$dir" JOBS="$half" build >"$build/logs/$name.log" 2>&1
        echo $? >"$build/logs/$name.built" ) &
      ;;
    *)
      ( make -C "$root/$suite" run BUILD="$dir" JOBS="$quarter" "${verilator[@]}" >"$build/logs/$name.log" 2>&1
        echo $? >"$build/logs/$name.status"
        echo $(( $(date +%s) - start )) >"$build/logs/$name.time" ) &
      ;;
  esac
done

# Top-level tests as one queue over both builds, at most JOBS at once, each from its own
# one-line list so that the testbench Makefile gives its verdict and figures
queue=()
for suite in "${top[@]}"; do
  name=$(echo "$suite" | tr '/' '_')
  mkdir -p "$build/$name/runs"
  index=0
  while read -r line; do
    index=$((index + 1))
    printf '%s\n' "$line" >"$build/$name/runs/$(printf %03d $index).list"
  done < <(top_list "$suite")
done
for pass in 1 2; do
  for suite in "${top[@]}"; do
    name=$(echo "$suite" | tr '/' '_')
    for list in "$build/$name"/runs/*.list; do
      if grep -qE "$first" "$list"; then long=1; else long=2; fi
      [ $long = $pass ] && queue+=("$suite $list")
    done
  done
done

declare -A running=() built=()
while [ ${#queue[@]} -gt 0 ]; do
  for suite in "${top[@]}"; do
    name=${suite//\//_}
    [ -s "$build/logs/$name.built" ] && built[$suite]=$(cat "$build/logs/$name.built")
  done
  waiting=()
  for item in "${queue[@]}"; do
    suite=${item%% *}
    list=${item#* }
    if [ -z "${built[$suite]:-}" ] || [ ${#running[@]} -ge "$jobs" ]; then
      waiting+=("$item")
    elif [ "${built[$suite]}" -eq 0 ]; then
      top_make "$suite" "$build/${suite//\//_}" -s run LIST="$list" >"${list%.list}.log" 2>&1 &
      running[$!]=1
    fi
  done
  queue=("${waiting[@]}")
  [ ${#queue[@]} -eq 0 ] && break
  wait -n -p finished
  unset "running[${finished:-none}]"
done
wait

# One closing line per top-level suite, and none if a test did not close
for suite in "${top[@]}"; do
  name=$(echo "$suite" | tr '/' '_')
  log=$build/logs/$name.log
  status=$(cat "$build/logs/$name.built")
  if [ "$status" -eq 0 ]; then
    lists=("$build/$name"/runs/*.list)
    cat "$build/$name"/runs/*.log >>"$log" 2>/dev/null
    if [ "$(grep -cE '^[0-9]+ passed, [0-9]+ failed' "$log")" -eq ${#lists[@]} ]; then
      sed -i -E '/^[0-9]+ passed, [0-9]+ failed/d' "$log"
      echo "$(grep -c '^PASS ' "$log") passed, $(grep -c '^FAIL ' "$log") failed" >>"$log"
      grep -q '^FAIL ' "$log" && status=1
    else
      sed -i -E 's/^([0-9]+ passed, [0-9]+ failed)/test: \1/' "$log"
      status=1
    fi
  fi
  echo "$status" >"$build/logs/$name.status"
  echo $(( $(date +%s) - start )) >"$build/logs/$name.time"
done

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

echo "$(( $(date +%s) - start )) s with $jobs jobs"
echo "known failures: $known_failed, broken suites: $broken"
echo "$passed passed, $((failed + broken)) failed"
[ $failed -eq 0 ] && [ $broken -eq 0 ]
