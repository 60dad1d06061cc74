#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run.sh [--check] UNIT|ID...   runs the rows of dv/mutants/table.tsv
# for those units or row ids. --check only tests that every row's line still
# holds its old text, without building.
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

check_only=0
if [ "${1:-}" = "--check" ]; then
  check_only=1
  shift
fi

units=" $* "
rows=$(tail -n +2 "$table" | awk -F'\t' -v units="$units" 'index(units, " " $1 " ") || index(units, " " $2 " ")')
[ -n "$rows" ] || { echo "mutants: no rows for:$units"; exit 1; }

# -----------------------------------------------------------------------------
# Row state
# -----------------------------------------------------------------------------
# OK when the line still holds the old text, MOVED with the one line that now
# holds it, GONE otherwise
row_state() {
  local file=$1 line=$2 old=$3
  [ -f "$file" ] || { echo GONE; return; }
  OLD_TEXT=$old awk -v line="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD_TEXT"] { if (NR == line) here = 1; places++; last = NR }
    END {
      if (here) print "OK"
      else if (places == 1) print "MOVED " last
      else print "GONE"
    }' "$file"
}
export -f row_state

if [ $check_only -eq 1 ]; then
  stale=0
  while IFS=$'\t' read -r id unit file line class op old new test; do
    state=$(cd "$root" && row_state "$file" "$line" "$old")
    if [ "$state" != "OK" ]; then
      echo "$id $state: $file:$line"
      stale=$((stale + 1))
    fi
  done <<< "$rows"
  echo "mutants: $stale of $(echo "$rows" | wc -l) rows out of date"
  [ $stale -eq 0 ]
  exit
fi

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
  local state
  state=$(cd "$copy" && row_state "$file" "$line" "$old")
  if [ "$state" != "OK" ]; then
    echo "$id ${state// /_}"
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

# A row that does not build or whose line moved or is gone fails the run until
# the table is brought up to date (draw.py --refresh, draw.py --drop ID)
stale=$(echo "$results" | awk '$2 == "NOBUILD" || $2 == "GONE" || $2 ~ /^MOVED/ {print $1}' | xargs)
echo "mutants: $killed killed, $(echo $survived | wc -w) survived unwaived, $timeouts timed out," \
     "$(echo $stale | wc -w) not built, moved or gone"
[ -z "$stale" ] || echo "mutants: table out of date in rows $stale"
[ -z "$survived" ] && [ "$timeouts" -eq 0 ] && [ -z "$stale" ]
