#!/usr/bin/env bash
# =============================================================================
# run.sh : SymbiYosys proofs and their broken-copy checks
# =============================================================================
# Usage: run.sh prove    runs every proof, fails on any result but PASS
#        run.sh broken   runs each proof on a broken copy, fails unless it fails
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
work=build/formal
limit=${FORMAL_LIMIT:-600}
mode=${1:-prove}
mkdir -p "$work"

# -----------------------------------------------------------------------------
# Reduced packages
# -----------------------------------------------------------------------------
# The RTL takes its sizes from the packages, so a small proof reads a copy of a
# package with a few constants changed. A constant that no longer matches stops
# the run, so the copies cannot drift silently from the RTL.
shrink() {
  local src=$1 dst=$2
  shift 2
  mkdir -p "$(dirname "$dst")"
  cp "$src" "$dst"
  local pair name value
  for pair in "$@"; do
    name=${pair%%=*}
    value=${pair#*=}
    sed -i -E "s/^(\s*localparam int unsigned $name\s*=\s*)[0-9]+;/\1$value;/" "$dst"
    if ! grep -Eq "^\s*localparam int unsigned $name\s*=\s*$value;" "$dst"; then
      echo "formal: cannot set $name in $dst"
      exit 1
    fi
  done
}

shrink rtl/vgm_pkg.sv               $work/pkg4/vgm_pkg.sv        READ_ID_NUM=4 READ_ID_W=2
shrink rtl/cache/vgm_cache_pkg.sv   $work/pkg4/vgm_cache_pkg.sv  SLOT_NUM=6 SLOT_W=3 SCOUNT_W=3
shrink rtl/vgm_pkg.sv               $work/pkg8/vgm_pkg.sv        READ_ID_NUM=8 READ_ID_W=3
shrink rtl/cache/vgm_cache_pkg.sv   $work/pkg8/vgm_cache_pkg.sv  SLOT_NUM=5 SLOT_W=3 SCOUNT_W=3
shrink rtl/enc/vgm_enc_pkg.sv       $work/pkg8w/vgm_enc_pkg.sv   RATE_DEPTH=8 RATE_AW=3 CHUNK_WORDS_MAX=3

# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
# run_sby NAME SBY TASK EXPECT
run_sby() {
  local name=$1 sby=$2 task=$3 expect=$4
  local dir=$work/$name
  local log=$dir.log
  local start end result
  start=$(date +%s)
  timeout "$limit" sby -f -d "$dir" "$sby" "$task" >"$log" 2>&1
  end=$(date +%s)
  result=$(sed -n -E 's/.*DONE \(([A-Z]+), rc=[0-9]+\).*/\1/p' "$log" | tail -n 1)
  [ -n "$result" ] || result=TIMEOUT_OR_ERROR
  local where
  where=$(grep -m1 -o 'failed assertion .*' "$log" | sed 's/.*_witness_\.[^ ]* at //')
  printf '%-28s %-8s %5ss %s\n' "$name" "$result" "$((end - start))" "$where" | tee -a "$summary"
  [ "$result" = "$expect" ]
}

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
proofs=(
  "cache_rid_4     cache_rid   prove4"
  "cache_rid_8     cache_rid   prove8"
  "rate_buffer_8   rate_buffer prove8w"
  "rate_buffer_256 rate_buffer prove256"
  "regs_epoch      regs_epoch  prove"
  "regs_commit_3   regs_commit prove3"
  "regs_commit_189 regs_commit prove189"
  "axi_rd          axi_rd      prove"
)

status=0

if [ "$mode" = prove ]; then
  summary=$work/summary.txt
  : >"$summary"
  for row in "${proofs[@]}"; do
    read -r name sby task <<<"$row"
    run_sby "$name" "dv/formal/$sby.sby" "$task" PASS || status=1
  done
  [ $status -eq 0 ] && echo "formal: all proofs passed" || echo "formal: FAILED"
  exit $status
fi

# -----------------------------------------------------------------------------
# Broken copies
# -----------------------------------------------------------------------------
# Each row of broken.tsv replaces one line of a unit in a copy, and the proof
# must then fail.
if [ "$mode" = broken ]; then
  summary=$work/broken/summary.txt
  mkdir -p "$work/broken"
  : >"$summary"
  while IFS=$'\t' read -r id sby task file old new; do
    case "$id" in ''|\#*) continue ;; esac
    copy=$work/broken/$id.src
    rm -rf "$copy" "$copy.sby"
    mkdir -p "$copy"
    cp "$file" "$copy/"
    if ! OLD="$old" NEW="$new" python3 - "$copy/$(basename "$file")" <<'PY'
import os, sys
path = sys.argv[1]
text = open(path).read()
old, new = os.environ["OLD"], os.environ["NEW"]
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
    then
      echo "$id: text to break not found once in $file" | tee -a "$summary"
      status=1
      continue
    fi
    sed "s#^\(\([a-z0-9]*: \)\?\)$file\$#\1$copy/$(basename "$file")#" "dv/formal/$sby.sby" >"$copy.sby"
    if ! grep -q "$copy/" "$copy.sby"; then
      echo "$id: $file not in $sby.sby" | tee -a "$summary"
      status=1
      continue
    fi
    run_sby "broken/$id" "$copy.sby" "$task" FAIL || status=1
  done <dv/formal/broken.tsv
  [ $status -eq 0 ] && echo "formal-broken: every broken copy failed its proof" || echo "formal-broken: FAILED"
  exit $status
fi

echo "run.sh: unknown mode $mode"
exit 1
