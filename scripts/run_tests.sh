#!/usr/bin/env bash
# Runs every test suite and sums the results; known failures are listed in dv/tests/cases/known_failures.txt
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}
known=$root/dv/tests/cases/known_failures.txt
suites=(dv/model dv/unit/regs dv/unit/book dv/unit/syst dv/tb dv/tb_ratio)
mkdir -p "$build/logs"

passed=0
failed=0
known_failed=0
broken=0

for suite in "${suites[@]}"; do
  name=$(echo "$suite" | tr '/' '_')
  log=$build/logs/$name.log
  echo "== $suite"
  make -C "$root/$suite" run BUILD="$build/$name" >"$log" 2>&1
  status=$?
  if ! grep -Eq '^[0-9]+ passed, [0-9]+ failed' "$log"; then
    echo "SUITE BROKEN $suite (exit $status, no summary line); see $log"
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

echo "known failures: $known_failed, broken suites: $broken"
echo "$passed passed, $((failed + broken)) failed"
[ $failed -eq 0 ] && [ $broken -eq 0 ]
