#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run test targets in parallel and summarize
# =============================================================================
set -uo pipefail

build=${BUILD:-build}
parallel=${TEST_PARALLEL:-$(( $(nproc) < 3 ? $(nproc) : 3 ))}
logs="$build/logs"
data="$build/coverage-data"
done_stamp="$build/tests.done"
started=$(date +%s)

rm -rf "$data" "$done_stamp"
mkdir -p "$logs" "$data"

# Each target writes its coverage data, when built for it, to a folder of its
# own. Its CPU time is that of every process it started.
run_one() {
  local target=$1
  local start=$SECONDS result
  mkdir -p "$data/$target"
  if COVERAGE_DATA="$data/$target" make --no-print-directory "$target" > "$logs/$target.log" 2>&1; then
    result=PASS
  else
    result=FAIL
  fi
  times > "$logs/$target.times"
  echo "$result $target $((SECONDS - start)) s wall $(tail -n 1 "$logs/$target.times" |
    awk '{ for (i = 1; i <= NF; i++) { split($i, part, "m"); sub("s", "", part[2]); total += part[1] * 60 + part[2] } }
         END { printf "%.0f", total }') s CPU"
}
export -f run_one
export logs data

# Targets start in the order given, so the longest goes first
results=$(printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_one {}')
echo "$results"

# Failing logs
for target in $(echo "$results" | awk '$1 == "FAIL" {print $2}'); do
  echo "---- $target (last 40 lines of $logs/$target.log)"
  tail -n 40 "$logs/$target.log"
done

# CPU time of every process the runs started
times > "$build/times.raw"
echo "test: $SECONDS s wall, $(tail -n 1 "$build/times.raw" | sed 's/ / user, /') system CPU," \
  "$parallel targets at a time"

passed=$(echo "$results" | grep -c '^PASS' || true)
failed=$(echo "$results" | grep -c '^FAIL' || true)
echo "test: $passed passed, $failed failed"

# The stamp carries the start time, so that an edit during the run makes it stale
if [ "$failed" -eq 0 ] && [ "$passed" -eq "$#" ] && [ "$passed" -gt 0 ]; then
  touch -d "@$started" "$done_stamp"
  exit 0
fi
exit 1
