#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run.sh UNIT...   runs the rows of dv/mutants/table.tsv for those units
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/table.tsv"
waivers="$root/dv/mutants/waivers.tsv"
work="$root/${BUILD:-build}/mutants"
cores=$(nproc)
parallel=${MUTANT_PARALLEL:-$(( cores > 3 ? cores / 2 : 2 ))}
jobs=${MUTANT_JOBS:-2}
limit=${MUTANT_TIMEOUT:-2700}
mkdir -p "$work"

# Every copy compiles through one cache, with paths relative to the source
# folder, so a model that the row leaves unchanged is not compiled again
export CCACHE_DIR=${CCACHE_DIR:-$root/${BUILD:-build}/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

[ -f "$table" ] || { echo "mutants: no table"; exit 1; }

units=" $* "
rows=$(tail -n +2 "$table" | awk -F'\t' -v units="$units" 'index(units, " " $2 " ")')
[ -n "$rows" ] || { echo "mutants: no rows for units:$units"; exit 1; }

# Rows of the texel cache build two models of the largest unit, so they start
# first and the last rows to finish are short ones
rows=$(echo "$rows" | awk -F'\t' '{ print ($9 == "test-cache" ? 0 : 1) "\t" $0 }' | sort -s -t$'\t' -k1,1n | cut -f2-)

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy="$work/$id"
  local start=$SECONDS
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - Makefile rtl dv mk sw 2>/dev/null) | tar xf - -C "$copy"
  rm -rf "$copy/dv/mutants"

  # Line must still hold the old text
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id GONE"
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
  NEWLINE="$indent$new" perl -i -pe 'if ($. == '"$line"') { $_ = "$ENV{NEWLINE}\n"; }' "$copy/$file"

  # The first failing case ends the run, and the builds are removed after it
  (cd "$copy" && timeout "$limit" make --no-print-directory BUILD=build COVERAGE=0 JOBS="$jobs" KEEP_GOING= "$test") \
    > "$copy/run.log" 2>&1
  local status=$?
  rm -rf "$copy/build"

  # A build error or a wall-clock time-out is no kill
  local result
  if [ $status -eq 0 ]; then
    result=SURVIVED
  elif [ $status -eq 124 ]; then
    result=TIMEOUT
  elif grep -qE 'Exiting due to|error: ' "$copy/run.log" && \
       ! grep -qE 'Verilog \$stop|Assertion failed|FAIL|MISMATCH|[Ww]atchdog|mismatch' "$copy/run.log"; then
    result=NOBUILD
  else
    result=KILLED
  fi
  echo "$id $result $((SECONDS - start)) s"
}
export -f run_row
export work root jobs limit

# -----------------------------------------------------------------------------
# Mutants and summary
# -----------------------------------------------------------------------------
results=$(echo "$rows" | while IFS=$'\t' read -r id unit file line class op old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$parallel" bash -c 'run_row "$@"' _ | sort)
echo "$results"

killed=$(echo "$results" | grep -c ' KILLED ' || true)
survived=""
for id in $(echo "$results" | awk '$2 == "SURVIVED" {print $1}'); do
  if [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
    echo "$id waived: $(grep "^$id	" "$waivers" | cut -f2)"
  else
    survived="$survived $id"
  fi
done
timeouts=$(echo "$results" | grep -c ' TIMEOUT ' || true)
other=$(echo "$results" | grep -cE ' (NOBUILD|GONE)( |$)' || true)
echo "mutants: $killed killed, $(echo $survived | wc -w) survived unwaived, $timeouts timed out, $other not built or gone"
[ -z "$survived" ] && [ "$timeouts" -eq 0 ]
