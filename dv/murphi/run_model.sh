#!/usr/bin/env bash
# =============================================================================
# run_model.sh : generate, build and run one Murphi model
# =============================================================================
# Usage: run_model.sh MODEL.m BUILD_DIR [expect-error] [CONSTANT=value ...]
#        [skip-cover="name" ...]
set -euo pipefail

model=$1
build=$2
shift 2
expect=pass
if [ "${1:-}" = expect-error ]; then
  expect=error
  shift
fi

name=$(basename "$model" .m)
for setting in "$@"; do
  case $setting in
    skip-cover=*) ;;
    *) name="${name}_${setting%%=*}" ;;
  esac
done
mkdir -p "$build"
source="$build/$name.m"
cp "$model" "$source"

# Constants are overridden, and covers that the size cannot reach are
# removed, in the copy only
skipped=""
for setting in "$@"; do
  case $setting in
    skip-cover=*)
      cover=${setting#skip-cover=}
      grep -Fxq "cover \"$cover\"" "$source" || { echo "FAIL $name: no cover \"$cover\""; exit 1; }
      awk -v head="cover \"$cover\"" '$0 == head { drop = 1 } drop && /^$/ { drop = 0 } !drop' \
        "$source" > "$source.tmp"
      mv "$source.tmp" "$source"
      skipped="$skipped, cover \"$cover\" skipped"
      ;;
    *)
      constant=${setting%%=*}
      value=${setting#*=}
      grep -Eq "^\s+$constant\s*:" "$source" || { echo "FAIL $name: no constant $constant"; exit 1; }
      sed -Ei "s/^(\s+$constant\s*:\s*)[^;]+;/\1$value;/" "$source"
      ;;
  esac
done

command -v rumur > /dev/null || { echo "FAIL $name: rumur not found"; exit 1; }
rumur --quiet --threads 2 --deadlock-detection stuck --output "$build/$name.c" "$source" ||
  { echo "FAIL $name: rumur could not generate the verifier"; exit 1; }
cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread ||
  { echo "FAIL $name: the verifier does not compile"; exit 1; }

start=$SECONDS
status=0
timeout 300 "$build/$name" > "$build/$name.out" 2>&1 || status=$?
elapsed=$((SECONDS - start))

states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$name.out" | tail -1 || true)
found=$(grep -A2 'error trace for the error' "$build/$name.out" | sed -n 3p | sed 's/^\s*//' || true)
# A liveness failure is reported with the property's name instead
if [ -z "$found" ]; then
  found=$(grep -Eo 'liveness property "[^"]+" violated' "$build/$name.out" | head -1 || true)
fi
# A cover that is never reached is an error without a trace
uncovered=$(grep -Eo 'cover "[^"]+" not hit' "$build/$name.out" | paste -sd, - || true)
if [ -z "$found" ] && [ -n "$uncovered" ]; then
  found=$uncovered
fi

if [ $status -eq 124 ]; then
  echo "FAIL $name: time-out after 300 s"
  exit 1
fi
if [ -z "$states" ]; then
  echo "FAIL $name: no result in $build/$name.out"
  exit 1
fi
if [ "$expect" = pass ]; then
  if [ $status -ne 0 ] || ! grep -q 'No error found' "$build/$name.out"; then
    echo "FAIL $name: $found ($states, $elapsed s), trace in $build/$name.out"
    exit 1
  fi
  echo "PASS $name: $states in $elapsed s$skipped"
else
  if [ -z "$found" ] || [ "$found" = "$uncovered" ]; then
    echo "FAIL $name: expected a counterexample, none found ($states, $elapsed s)"
    exit 1
  fi
  echo "PASS $name: counterexample \"$found\" ($states, $elapsed s)"
fi
