#!/usr/bin/env bash
# Build and run the stateful memory testbench
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
DTX_ROOT="${DTX_ROOT:-$(cd "$here/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-/work/build/stateful}"
SEED="${SEED:-1}"
export DTX_ROOT

mkdir -p "$BUILD_DIR"
echo "run.sh: building tb_stateful from $DTX_ROOT in $BUILD_DIR"
verilator --binary --timing --assert -j "${JOBS:-2}" -MAKEFLAGS "OPT_FAST=-O1" -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  --top-module tb_stateful --Mdir "$BUILD_DIR/obj" -o tb_stateful \
  -f "$DTX_ROOT/rtl/common.f" -f "$DTX_ROOT/rtl/stage/stateful.f" \
  "$DTX_ROOT/formal/stateful/dtx_stateful_formal.sv" \
  "$here/stateful_model_pkg.sv" "$here/tb_stateful.sv" >"$BUILD_DIR/build.log" 2>&1 || {
  tail -40 "$BUILD_DIR/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

echo "run.sh: running with seed $SEED"
status=0
"$BUILD_DIR/obj/tb_stateful" +verilator+seed+"$SEED" +verilator+rand+reset+2 "$@" |
  tee "$BUILD_DIR/run.log" || status=1
# An assertion stops the simulation, so count the test it stopped as failed
if ! grep -q "^[0-9]* passed, 0 failed" "$BUILD_DIR/run.log"; then
  if ! grep -q "^[0-9]* passed, [0-9]* failed" "$BUILD_DIR/run.log"; then
    passed=$(grep -c ": passed (" "$BUILD_DIR/run.log" || true)
    failed=$(grep -c ": FAILED (" "$BUILD_DIR/run.log" || true)
    echo "$passed passed, $((failed + 1)) failed"
  fi
  status=1
fi
exit "$status"
