#!/usr/bin/env bash
# Reports RTL line, branch and cover-point coverage of the last make test, running the suites
# with coverage counters first where that run is missing, failed or older than the sources
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}
stamp=$build/logs/coverage.stamp

tests=0
if [ -f "$stamp" ] && [ "$(cat "$stamp")" = "$("$root/scripts/source_digest.sh") 0 0" ]; then
  echo "coverage data of the last make test, taken from the current sources"
else
  BUILD=$build COVERAGE=1 "$root/scripts/run_tests.sh"
  tests=$?
fi
python3 "$root/scripts/coverage_report.py" "$root" "$build"
report=$?
[ $tests -eq 0 ] && [ $report -eq 0 ]
