#!/usr/bin/env bash
# Build and run the reorder queue and pipe entry tests
set -u

DTX_ROOT=${DTX_ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}
BUILD_DIR=${BUILD_DIR:-$DTX_ROOT/build/unit/reorder}
export DTX_ROOT
HERE=$(cd "$(dirname "$0")" && pwd)
source "$DTX_ROOT/scripts/unit_lib.sh"

passed=0
failed=0

for bench in tb_dtx_reorder tb_dtx_pipe_entry; do
  out=$BUILD_DIR/reorder/$bench
  if ! unit_build "$out/obj" "$bench" --timescale 1ns/1ps \
      -f "$DTX_ROOT/rtl/common.f" -f "$DTX_ROOT/rtl/reorder/reorder.f" \
      "$HERE/$bench.sv"; then
    echo "$passed passed, $((failed + 1)) failed"
    exit 3
  fi
  echo "== running $bench"
  "$out/obj/$bench" +verilator+seed+${SEED:-1} +verilator+rand+reset+2 "$@" | tee "$out/run.log"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/run.log" | tail -1)
  if [ -n "$summary" ]; then
    passed=$((passed + $(echo "$summary" | cut -d' ' -f1)))
    failed=$((failed + $(echo "$summary" | cut -d' ' -f3)))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
