#!/usr/bin/env bash
# Build and run the reorder queue and pipe entry tests
set -u

DTX_ROOT=${DTX_ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}
BUILD_DIR=${BUILD_DIR:-/work/build/ctl}
export DTX_ROOT
HERE=$(cd "$(dirname "$0")" && pwd)

passed=0
failed=0

for bench in tb_dtx_reorder tb_dtx_pipe_entry; do
  out=$BUILD_DIR/reorder/$bench
  mkdir -p "$out"
  echo "== building $bench in $out"
  if ! verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --timescale 1ns/1ps \
      -f "$DTX_ROOT/rtl/common.f" -f "$DTX_ROOT/rtl/reorder/reorder.f" \
      "$HERE/$bench.sv" --top-module "$bench" \
      --Mdir "$out/obj" -o "$bench" >"$out/build.log" 2>&1; then
    tail -30 "$out/build.log"
    echo "$bench: build failed"
    failed=$((failed + 1))
    continue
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
