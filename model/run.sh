#!/bin/sh
# Check one Murphi protocol model

set -eu

if [ $# -lt 1 ]; then
  echo "usage: $0 NAME [CONSTANT=VALUE ...]" >&2
  exit 2
fi

name=$1
shift
here=$(cd "$(dirname "$0")" && pwd)
source_file=$here/$name.m
build=${BUILD_DIR:-/tmp/dtx-model}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}

if [ ! -f "$source_file" ]; then
  echo "FAIL $name: no model $source_file" >&2
  exit 1
fi
for tool in rumur gcc timeout stdbuf; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "FAIL $name: $tool not found (apt-get install rumur gcc)" >&2
    exit 1
  fi
done

mkdir -p "$build"
tag=$name
for setting in "$@"; do
  tag=$tag-${setting%%=*}-${setting#*=}
done
model=$build/$tag.m
cp "$source_file" "$model"

# Apply constant overrides (BusyFromAccept=false replaces that constant's value)
for setting in "$@"; do
  constant=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $constant : " "$model"; then
    echo "FAIL $name: no constant $constant" >&2
    exit 1
  fi
  sed -i "s/^  $constant : .*;/  $constant : $value;/" "$model"
done

# Generate and compile the verifier
# Two threads checked these models faster than eight on the machines
# measured, and CI machines may have only two cores.
echo "== $tag: rumur ($threads threads)"
rumur --threads "$threads" --output "$build/$tag.c" "$model"
echo "== $tag: gcc -O2 -mcx16"
gcc -O2 -mcx16 -o "$build/$tag" "$build/$tag.c" -lpthread

# Run it against the time limit
echo "== $tag: checking (limit ${limit}s, log $build/$tag.log)"
start=$(date +%s)
status=0
timeout "$limit" stdbuf -oL "$build/$tag" >"$build/$tag.log" 2>&1 &
checker=$!
while kill -0 $checker 2>/dev/null; do
  sleep 1
  elapsed=$(( $(date +%s) - start ))
  if [ $(( elapsed % 10 )) -eq 0 ] && kill -0 $checker 2>/dev/null; then
    progress=$(grep -E "states explored|constraints proved" "$build/$tag.log" | tail -n 1 | sed 's/^[[:space:]]*//')
    echo "   ${elapsed}s: $progress"
  fi
done
wait $checker || status=$?
elapsed=$(( $(date +%s) - start ))

states=$(grep -E "states, .* rules fired" "$build/$tag.log" | sed 's/^[[:space:]]*//')
if [ $status -eq 124 ]; then
  echo "FAIL $tag: no result within ${limit}s"
  exit 1
fi
if [ $status -ne 0 ] || ! grep -q "No error found" "$build/$tag.log"; then
  sed -n '/error trace/,$p' "$build/$tag.log" | grep -E "failed|error|^Rule" | head -n 40
  echo "FAIL $tag: error found after ${elapsed}s ($states)"
  exit 1
fi
echo "PASS $tag: ${elapsed}s, $states"
