#!/usr/bin/env bash
# Runs every suite with coverage counters, then reports RTL line, branch and cover-point coverage
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}/coverage

BUILD=$build COVERAGE=1 "$root/scripts/run_tests.sh"
tests=$?
python3 "$root/scripts/coverage_report.py" "$root" "$build"
report=$?
[ $tests -eq 0 ] && [ $report -eq 0 ]
