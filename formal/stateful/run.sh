#!/usr/bin/env bash
# Prove stateful forwarding against the serial shadow model
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
DTX_ROOT="${DTX_ROOT:-$(cd "$here/../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-/work/build/stateful}/formal"
export TMPDIR=/tmp

mkdir -p "$BUILD_DIR"
status=0
for task in arrays meters; do
  echo "run.sh: proving $task from $DTX_ROOT in $BUILD_DIR/$task"
  # Run from the proof folder, because the file list is relative to it
  if (cd "$DTX_ROOT/formal/stateful" && sby -f -d "$BUILD_DIR/$task" stateful.sby "$task") \
    >"$BUILD_DIR/$task.log" 2>&1 && grep -q "DONE (PASS" "$BUILD_DIR/$task.log"; then
    echo "run.sh: $task passed, bounded at $(sed -n "s/^$task: depth //p" \
      "$DTX_ROOT/formal/stateful/stateful.sby") steps"
  else
    tail -n 20 "$BUILD_DIR/$task.log"
    echo "run.sh: $task did not pass"
    status=1
  fi
done
exit "$status"
