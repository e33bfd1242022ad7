#!/usr/bin/env bash
# Applies each row of dv/tests/cases/mutants.tsv to its own copy and runs the row's test
# Usage: scripts/mutants_run.sh [id ...]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/tests/cases/mutants.tsv
work=${BUILD:-$root/build}/mutants
# One slot per job of JOBS, but no more than one per 4 GB. A top-level build holds about 2 GB of
# Verilator while its C++ compiles at up to 1.5 GB more, and eight of them at once thrash a
# 24 GB machine until the build time-out.
memory=$(awk '/^MemTotal/ {print int($2 / 4000000)}' /proc/meminfo)
jobs=${JOBS:-$(nproc)}
parallel=${MUTANT_JOBS:-$(( jobs < memory ? jobs : memory ))}
[ "$parallel" -ge 1 ] || parallel=1
build_timeout=${MUTANT_BUILD_TIMEOUT:-2400}
run_timeout=${MUTANT_RUN_TIMEOUT:-1800}
mkdir -p "$work"

# Rows as id, file, line, old, new, test, waiver. Rows added by a later draw name their own
# commit in a "# Rows mA to mB added at commit" line.
base=$(sed -n 's/^# Drawn at commit \([0-9a-f]*\).*/\1/p' "$table")
row_base() {
  awk -v id="${1#m}" -v base="$base" '
    /^# Rows m[0-9]+ to m[0-9]+ added at commit [0-9a-f]+/ {
      first = substr($3, 2) + 0; last = substr($5, 2) + 0
      if (id + 0 >= first && id + 0 <= last) base = $9
    }
    END { print base }' "$table"
}
rows=$(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 10 {print}' "$table")
if [ $# -gt 0 ]; then
  rows=$(echo "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
fi

# Every copy is taken from one snapshot, so that an edit during the run cannot split them
source=$work/source
rm -rf "$source"
mkdir -p "$source"
cp -r "$root/rtl" "$root/dv" "$root/scripts" "$source/"

# The rft_book copies compile their C++ at -O0, because their tests run for seconds. The
# top-level copies keep the testbench's own options (the design at -O1, the test coroutines
# unoptimised), because a fault that stalls the design can run for minutes at -O0 before the
# cycle watchdog stops it, and the cache serves most objects either way.
if ! grep -q 'CXX_OPT)' "$source/dv/unit/book/Makefile"; then
  echo "dv/unit/book/Makefile no longer takes the C++ options from CXX_OPT"
  exit 1
fi

copy_tree() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$source/rtl" "$source/dv" "$source/scripts" "$dir/"
}

# The table numbers lines as they were at the draw. Every line is followed through a diff
# against that commit, or else found as the nearest copy of its old text.
# Exit 3: the old text is gone. Exit 4: two copies are equally near.
apply_fault() {
  python3 - "$root" "$@" <<'EOF'
import difflib, pathlib, subprocess, sys
root, base, path, file, number, old, new = sys.argv[1:8]
path, number = pathlib.Path(path), int(number)
window = 200
lines = path.read_text().split("\n")


# Spacing inside a line is not compared, because the formatter realigns assignments
def squeeze(text):
    return " ".join(text.split())


def holds(n):
    return 1 <= n <= len(lines) and squeeze(lines[n - 1]) == squeeze(old)


# The diff goes first even when the old number still holds the old text, because another copy
# of the same text can have moved onto that number
moved = None
drawn = subprocess.run(["git", "-C", root, "show", f"{base}:{file}"], capture_output=True,
                       text=True)
if base and drawn.returncode == 0:
    matcher = difflib.SequenceMatcher(None, drawn.stdout.split("\n"), lines, autojunk=False)
    for start, there, size in matcher.get_matching_blocks():
        if start < number <= start + size:
            moved = number - start + there
if moved is not None and holds(moved):
    target = moved
else:
    centre = moved or number
    near = sorted((abs(n - centre), n) for n in range(1, len(lines) + 1)
                  if holds(n) and abs(n - centre) <= window)
    if not near:
        sys.exit(3)
    if len(near) > 1 and near[0][0] == near[1][0]:
        sys.exit(4)
    target = near[0][1]
if target != number:
    print(f"line {number} is now line {target}")
text = lines[target - 1]
lines[target - 1] = text[:len(text) - len(text.lstrip())] + new
path.write_text("\n".join(lines))
print(target)
EOF
}

# The sources are named relative to the copy, so that the generated C++ of every copy is the
# same outside the changed module and ccache serves the rest
build_test() {
  local dir=$1 suite=$2 name=$3
  case $suite in
    tb)
      timeout "$build_timeout" make -C "$dir/dv/tb" build ROOT=../.. BUILD="$dir/tb" JOBS=1
      ;;
    unit/book)
      timeout "$build_timeout" make -C "$dir/dv/unit/book" build ROOT=../../.. BUILD="$dir/unit_book" JOBS=1 \
        CXX_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
      ;;
    unit/syst)
      local flavor=calendar
      case $name in ratio_*) flavor=ratio ;; esac
      timeout "$build_timeout" make -C "$dir/dv/unit/syst" "$dir/unit_syst/$flavor/Vtb_syst" \
        ROOT=../../.. BUILD="$dir/unit_syst" JOBS=1
      ;;
    *) echo "unknown suite $suite"; return 1 ;;
  esac
}

# Prints pass, fail: <reason>, timeout or no verdict: <reason>. A test fails when it reports
# FAIL (a check or the cycle watchdog) or the simulator reports an assertion. A crash with
# neither is no verdict.
run_test() {
  local dir=$1 suite=$2 name=$3 seed=$4 log status
  log=$dir/run-$name.log
  case $suite in
    tb)
      timeout "$run_timeout" "$dir/tb/obj/Vrft_tb_top" +TEST="$name" +SEED="$seed" \
        +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 </dev/null
      status=$?
      [ $status -eq 124 ] && { echo timeout; return; }
      if [ $status -eq 0 ] && grep -q "^PASS $name seed=$seed" "$log" && ! grep -q "%Error" "$log"; then
        echo pass
      elif grep -qE '^FAIL|%Error|%Fatal' "$log"; then
        echo "fail: $(grep -m1 -E '^FAIL|%Error|%Fatal' "$log")"
      else
        echo "no verdict: exit $status"
      fi
      ;;
    unit/*)
      local binary
      if [ "$suite" = unit/book ]; then
        binary=$dir/unit_book/Vtb_book
      else
        binary=$dir/unit_syst/calendar/Vtb_syst
        case $name in ratio_*) binary=$dir/unit_syst/ratio/Vtb_syst ;; esac
      fi
      timeout "$run_timeout" "$binary" +verilator+rand+reset+2 +verilator+seed+7 >"$log" 2>&1 </dev/null
      status=$?
      [ $status -eq 124 ] && { echo timeout; return; }
      # The suite runs every test in one simulation, so an assertion that stops it before
      # the named test reports counts against that test
      if grep -q "^PASS $name\$" "$log"; then
        echo pass
      elif grep -q "^FAIL $name:" "$log"; then
        echo "fail: $(grep -m1 "^FAIL $name:" "$log")"
      elif grep -qE '%Error|%Fatal' "$log"; then
        echo "fail: stopped before $name reported, $(grep -m1 -E '%Error|%Fatal' "$log")"
      else
        echo "no verdict: stopped before $name reported, exit $status"
      fi
      ;;
  esac
}

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id suite name seed outcome status
  read -r suite name seed <<<"$test"
  copy_tree "$dir"
  apply_fault "$(row_base "$id")" "$dir/$file" "$file" "$line" "$old" "$new" >"$dir/apply.log" 2>&1
  status=$?
  case $status in
    0) tail -n 1 "$dir/apply.log" >"$dir/line" ;;
    3) echo "line gone" >"$dir/result"; return ;;
    4) echo "line ambiguous, two copies of the old text equally near" >"$dir/result"; return ;;
    *) echo "not applied, $(tail -n 1 "$dir/apply.log")" >"$dir/result"; return ;;
  esac
  build_test "$dir" "$suite" "$name" >"$dir/build.log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo "build timeout" >"$dir/result"
    return
  elif [ $status -ne 0 ]; then
    echo "no build, exit $status" >"$dir/result"
    return
  fi
  outcome=$(run_test "$dir" "$suite" "$name" "${seed:-1}")
  case $outcome in
    pass) echo survived >"$dir/result" ;;
    fail:*) echo "killed ${outcome#fail: }" >"$dir/result" ;;
    *) echo "$outcome" >"$dir/result" ;;
  esac
}

# The unchanged design against every test of one group, as test|outcome lines
run_baseline() {
  local dir=$1 tests=$2 suite name seed status
  copy_tree "$dir"
  read -r suite name seed <<<"$(head -n 1 <<<"$tests")"
  build_test "$dir" "$suite" "$name" >"$dir/build.log" 2>&1
  status=$?
  if [ $status -ne 0 ]; then
    local reason="no build, exit $status"
    [ $status -eq 124 ] && reason="build timeout"
    sed "s/\$/|$reason/" <<<"$tests" >"$dir/result"
    echo "${dir##*/} build failed ($reason), last lines of $dir/build.log:"
    tail -n 5 "$dir/build.log"
    return
  fi
  : >"$dir/result"
  while read -r test; do
    read -r suite name seed <<<"$test"
    echo "$test|$(run_test "$dir" "$suite" "$name" "${seed:-1}")" >>"$dir/result"
  done <<<"$tests"
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
}

# The unchanged design must pass every test that the table names. Its builds share the slots
# with the mutants, and a row whose test fails unchanged is not judged.
start=$(date +%s)
groups=$(echo "$rows" | awk -F'\t' '{split($9, t, " "); g = t[1]; gsub("/", "-", g)
  if (t[1] == "unit/syst") g = g ((t[2] ~ /^ratio_/) ? "-ratio" : "-calendar"); print g}' | sort -u)
for group in $groups; do
  tests=$(echo "$rows" | awk -F'\t' -v g="$group" '{split($9, t, " "); h = t[1]; gsub("/", "-", h)
    if (t[1] == "unit/syst") h = h ((t[2] ~ /^ratio_/) ? "-ratio" : "-calendar"); if (h == g) print $9}' | sort -u)
  throttle
  run_baseline "$work/baseline-$group" "$tests" &
done

# Unit rows go first, so that the top-level baseline has filled the C++ cache by the time the
# top-level rows build
ordered=$(awk -F'\t' '$9 !~ /^tb / {print}' <<<"$rows"; awk -F'\t' '$9 ~ /^tb / {print}' <<<"$rows")
while IFS=$'\t' read -r id unit class file line operator old new test waiver; do
  throttle
  run_row "$id" "$file" "$line" "$old" "$new" "$test" &
done <<<"$ordered"
wait

declare -A base
for group in $groups; do
  while IFS='|' read -r test outcome; do
    base[$test]=$outcome
    [ "$outcome" = pass ] || echo "BASELINE FAIL $test: $outcome"
  done <"$work/baseline-$group/result"
done

killed=0
survived=0
waived=0
other=0
while IFS=$'\t' read -r id unit class file line operator old new test waiver; do
  if [ "${base[$test]:-}" != pass ]; then
    result="not run, $test fails on the unchanged design"
  else
    result=$(cat "$work/$id/result" 2>/dev/null || echo "no result")
  fi
  case $result in
    killed*) killed=$((killed + 1)) ;;
    survived)
      if [ "$waiver" != - ]; then
        waived=$((waived + 1))
        result="survived, waived: $waiver"
      else
        survived=$((survived + 1))
      fi
      ;;
    *) other=$((other + 1)) ;;
  esac
  now=$(cat "$work/$id/line" 2>/dev/null || echo "$line")
  [ "$now" != "$line" ] && line="$line, now $now"
  printf '%s %-5s %-8s %s:%s %s | %s\n' "$id" "$unit" "$class" "$file" "$line" "$test" "$result"
done <<<"$rows"

echo "$waived waived, $other not judged (line gone, no build, time-out, no verdict or failing baseline)"
echo "$(( $(date +%s) - start )) s on $parallel slots"
echo "$killed killed, $survived survived"
[ $survived -eq 0 ] && [ $other -eq 0 ]
