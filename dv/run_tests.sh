#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run test targets in parallel and summarize
# =============================================================================
set -uo pipefail

build=${BUILD:-build}
parallel=${TEST_PARALLEL:-3}
logs="$build/logs"
mkdir -p "$logs"

run_one() {
  local target=$1
  local start=$SECONDS
  if make --no-print-directory "$target" > "$logs/$target.log" 2>&1; then
    echo "PASS $target $((SECONDS - start)) s"
  else
    echo "FAIL $target $((SECONDS - start)) s"
  fi
}
export -f run_one
export logs

results=$(printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_one {}')
echo "$results"

# Failing logs
for target in $(echo "$results" | awk '$1 == "FAIL" {print $2}'); do
  echo "---- $target (last 40 lines of $logs/$target.log)"
  tail -n 40 "$logs/$target.log"
done

passed=$(echo "$results" | grep -c '^PASS' || true)
failed=$(echo "$results" | grep -c '^FAIL' || true)
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
