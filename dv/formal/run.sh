#!/usr/bin/env bash
# =============================================================================
# run.sh : SymbiYosys proofs and their broken-copy checks
# =============================================================================
# Usage: run.sh prove    runs every proof, fails on any result but PASS
#        run.sh broken   runs each proof on a broken copy, fails unless it fails
#        run.sh twins    runs each broken copy in Verilator, fails unless the
#                        row's SVA twin reports a failure
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
work=build/formal
limit=${FORMAL_LIMIT:-3600}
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
shrink rtl/cache/vgm_cache_pkg.sv   $work/pkg4/vgm_cache_pkg.sv  SLOT_NUM=6 SLOT_W=3 SCOUNT_W=3 \
       FLIP_RID_MAX=4 FLIP_SLOT_MAX=4
shrink rtl/vgm_pkg.sv               $work/pkg8/vgm_pkg.sv        READ_ID_NUM=8 READ_ID_W=3
shrink rtl/cache/vgm_cache_pkg.sv   $work/pkg8/vgm_cache_pkg.sv  SLOT_NUM=5 SLOT_W=3 SCOUNT_W=3 \
       FLIP_RID_MAX=4 FLIP_SLOT_MAX=4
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
# Broken copy
# -----------------------------------------------------------------------------
# break_copy DIR FILE TEXT BROKEN writes FILE to DIR with TEXT, which must occur
# exactly once, replaced by BROKEN
break_copy() {
  local dir=$1 file=$2
  rm -rf "$dir" "$dir.sby"
  mkdir -p "$dir"
  cp "$file" "$dir/"
  OLD="$3" NEW="$4" python3 - "$dir/$(basename "$file")" <<'PY'
import os, sys
path = sys.argv[1]
text = open(path).read()
old, new = os.environ["OLD"], os.environ["NEW"]
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
}

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
proofs=(
  "cache_rid_4     cache_rid    prove4"
  "cache_rid_8     cache_rid    prove8"
  "rate_buffer_8   rate_buffer  prove8w"
  "rate_buffer_256 rate_buffer  prove256"
  "regs_epoch      regs_epoch   prove"
  "regs_commit_3   regs_commit  prove3"
  "regs_commit_189 regs_commit  prove189"
  "axi_rd          axi_rd       prove"
  "cache_window    cache_window bmc"
)

status=0

# run_list LABEL SUMMARY ROW... runs each proof row and sets status unless all pass
run_list() {
  local label=$1 row name sby task
  summary=$2
  shift 2
  : >"$summary"
  for row in "$@"; do
    read -r name sby task <<<"$row"
    run_sby "$name" "dv/formal/$sby.sby" "$task" PASS || status=1
  done
  [ $status -eq 0 ] && echo "$label: all proofs passed" || echo "$label: FAILED"
}

if [ "$mode" = prove ]; then
  run_list formal "$work/summary.txt" "${proofs[@]}"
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
  while IFS=$'\t' read -r id sby task file old new twin; do
    case "$id" in ''|\#*) continue ;; esac
    [ "$sby" = - ] && continue
    copy=$work/broken/$id.src
    if ! break_copy "$copy" "$file" "$old" "$new"; then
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

# -----------------------------------------------------------------------------
# SVA twins on broken copies
# -----------------------------------------------------------------------------
# Each row of broken.tsv that names assertions in its last column runs its
# broken copy in Verilator under a random harness that keeps the environment
# rules of the proof, with the unit's bound checker. Every named assertion must
# report a failure. Each harness first runs on the unchanged unit, where no
# assertion may fail. The Verilator runtime and the harness main are compiled
# once per harness and reused by its copies.
if [ "$mode" = twins ]; then
  twins=$work/twins
  summary=$twins/summary.txt
  cycles=${TWIN_CYCLES:-20000}
  mkdir -p "$twins"
  : >"$summary"
  twin_flags=(--cc --exe --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint
              -Wno-style -CFLAGS -std=c++17 -Irtl)
  make_flags=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
  run_flags=(+verilator+seed+1 +verilator+rand+reset+2 +verilator+error+limit+100000000 "+cycles=$cycles")

  harness_of() {
    case $(basename "$1") in
      vgm_cache_rid.sv|vgm_cache_free_ring.sv|vgm_cache_issue_queue.sv) echo cache_rid ;;
      vgm_enc_rate_buffer.sv) echo rate_buffer ;;
      vgm_regs.sv|vgm_regs_bank.sv) echo regs ;;
      vgm_axi_rd.sv)          echo axi_rd ;;
      vgm_cache_window.sv)    echo cache_window ;;
    esac
  }

  # Reduced packages as in the proofs, so that the rings wrap and the buffer
  # fills within a short run
  sources_of() {
    case $1 in
      cache_rid)   echo "$work/pkg4/vgm_pkg.sv $work/pkg4/vgm_cache_pkg.sv rtl/cache/vgm_cache_column_write.sv" \
                        "rtl/cache/vgm_cache_free_ring.sv rtl/cache/vgm_cache_issue_queue.sv" \
                        "rtl/cache/vgm_cache_rid.sv" \
                        "rtl/checkers/vgm_cache_rid_checker.sv" ;;
      rate_buffer) echo "rtl/vgm_pkg.sv $work/pkg8w/vgm_enc_pkg.sv rtl/common/vgm_ram_1p.sv" \
                        "rtl/enc/vgm_enc_rate_buffer.sv rtl/checkers/vgm_enc_rate_buffer_checker.sv" ;;
      regs)        echo "rtl/vgm_pkg.sv rtl/regs/vgm_regs_bank.sv rtl/regs/vgm_regs.sv" \
                        "rtl/checkers/vgm_regs_checker.sv" ;;
      axi_rd)      echo "rtl/vgm_pkg.sv rtl/axi/vgm_axi_rd.sv rtl/checkers/vgm_axi_rd_checker.sv" ;;
      cache_window) echo "rtl/vgm_pkg.sv rtl/cache/vgm_cache_pkg.sv rtl/cache/vgm_cache_window.sv" \
                         "rtl/checkers/vgm_cache_window_checker.sv" ;;
    esac
  }

  top_of() {
    case $1 in
      rate_buffer) echo vgm_enc_rate_buffer_twin ;;
      *)           echo "vgm_${1}_twin" ;;
    esac
  }

  # verilate HARNESS DIR SOURCES...
  verilate() {
    local harness=$1 dir=$2
    shift 2
    local top
    top=$(top_of "$harness")
    verilator "${twin_flags[@]}" -CFLAGS "-DTWIN_TOP=V$top" -CFLAGS "-DTWIN_HEADER=\\\"V$top.h\\\"" \
      --top-module "$top" -Mdir "$dir" "$@" "dv/formal/twins/$top.sv" "$root/dv/formal/twins/tb_twin.cpp"
  }

  # simulate BINARY LOG runs to the end past every failure and keeps the first
  # failure of each assertion
  simulate() {
    "$1" "${run_flags[@]}" 2>&1 | awk '
      /Assertion failed in/ { name = $0; sub(/.*Assertion failed in /, "", name); sub(/:.*/, "", name)
                              if (seen[name]++) next }
      /Verilog \$stop, ignored/ { next }
      { print }' >"$2"
    return "${PIPESTATUS[0]}"
  }

  # Assertions that failed in a run log, in order, as time and name
  failures_of() {
    sed -n -E "s/^\[([0-9]+)\] %Error: .*Assertion failed in [^ ]*\.([A-Za-z0-9_]+): .*/\1 \2/p" "$1"
  }

  # TWIN_ROWS, a regular expression on the row id, limits the run to some rows
  # and their harnesses
  rows=${TWIN_ROWS:-.}
  harnesses=$(awk -F '\t' -v rows="$rows" '$1 !~ /^#/ && NF >= 4 && $1 ~ rows { print $4 }' \
                dv/formal/broken.tsv | while read -r file; do harness_of "$file"; done | sort -u)

  for harness in $harnesses; do
    dir=$twins/$harness
    rm -rf "$dir"
    mkdir -p "$dir"
    start=$(date +%s)
    # shellcheck disable=SC2046
    if ! verilate "$harness" "$dir/obj" $(sources_of "$harness") >"$dir/build.log" 2>&1 ||
       ! make -C "$dir/obj" -f "V$(top_of "$harness").mk" "${make_flags[@]}" >>"$dir/build.log" 2>&1; then
      printf '%-34s %-12s %s\n' "$harness" "no build" "see $dir/build.log" | tee -a "$summary"
      status=1
      continue
    fi
    simulate "$dir/obj/V$(top_of "$harness")" "$dir/run.log"
    rc=$?
    end=$(date +%s)
    first=$(failures_of "$dir/run.log" | head -n 1)
    activity=$(grep -v -E '^twin: [0-9]+ cycles$' "$dir/run.log" | sed -n 's/^twin: //p')
    if [ $rc -ne 0 ] || [ -n "$first" ] || ! grep -q "^twin: $cycles cycles" "$dir/run.log"; then
      printf '%-34s %-12s %5ss %s\n' "$harness" "FAILED" "$((end - start))" "${first:-rc $rc}" | tee -a "$summary"
      status=1
    else
      printf '%-34s %-12s %5ss %s\n' "$harness" "clean" "$((end - start))" "$activity" | tee -a "$summary"
    fi
  done

  copies=0
  while IFS=$'\t' read -r id sby task file old new twin; do
    case "$id" in ''|\#*) continue ;; esac
    [[ $id =~ $rows ]] || continue
    if [ -z "$twin" ] || [ "$twin" = - ]; then
      echo "$id: no assertion named" | tee -a "$summary"
      status=1
      continue
    fi
    copies=$((copies + 1))
    harness=$(harness_of "$file")
    base=$twins/$harness/obj
    dir=$twins/copies/$id
    start=$(date +%s)
    if ! break_copy "$dir.src" "$file" "$old" "$new"; then
      echo "$id: text to break not found once in $file" | tee -a "$summary"
      status=1
      continue
    fi
    sources=$(sources_of "$harness" | sed "s#\(^\| \)$file\( \|$\)#\1$dir.src/$(basename "$file")\2#")
    if ! grep -q "$dir.src/" <<<"$sources" || [ ! -x "$base/V$(top_of "$harness")" ]; then
      echo "$id: no $harness build or $file not among its sources" | tee -a "$summary"
      status=1
      continue
    fi
    rm -rf "$dir.obj"
    mkdir -p "$dir.obj"
    # shellcheck disable=SC2086
    if ! verilate "$harness" "$dir.obj" $sources >"$dir.log" 2>&1; then
      printf '%-34s %-12s %s\n' "$id" "no build" "see $dir.log" | tee -a "$summary"
      status=1
      continue
    fi
    for object in verilated verilated_threads tb_twin; do
      cp "$base/$object.o" "$base/$object.d" "$dir.obj/"
      touch "$dir.obj/$object.o"
    done
    if ! make -C "$dir.obj" -f "V$(top_of "$harness").mk" "${make_flags[@]}" >>"$dir.log" 2>&1; then
      printf '%-34s %-12s %s\n' "$id" "no build" "see $dir.log" | tee -a "$summary"
      status=1
      continue
    fi
    simulate "$dir.obj/V$(top_of "$harness")" "$dir.run.log"
    end=$(date +%s)
    first=$(failures_of "$dir.run.log" | head -n 1)
    printf '%-34s %5ss first %s\n' "$id" "$((end - start))" \
      "${first:+${first#* } in cycle $((${first%% *} / 10))}" | tee -a "$summary"
    for name in ${twin//,/ }; do
      seen=$(failures_of "$dir.run.log" | awk -v name="$name" '$2 == name { print $1; exit }')
      if [ -n "$seen" ]; then
        printf '  %-32s FAIL in cycle %s\n' "$name" "$((seen / 10))" | tee -a "$summary"
      else
        printf '  %-32s NOT SEEN\n' "$name" | tee -a "$summary"
        status=1
      fi
    done
  done <dv/formal/broken.tsv
  if [ $copies -eq 0 ]; then
    echo "formal-twins: no copy selected" | tee -a "$summary"
    status=1
  fi
  [ $status -eq 0 ] && echo "formal-twins: every named assertion failed on its copy" || echo "formal-twins: FAILED"
  exit $status
fi

echo "run.sh: unknown mode $mode"
exit 1
