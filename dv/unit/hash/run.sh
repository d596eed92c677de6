#!/usr/bin/env bash
# Build and run the stage hash testbench
set -euo pipefail

DTX_ROOT="${DTX_ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-/work/build/exact}/hash"
SEED="${SEED:-1}"
export DTX_ROOT

mkdir -p "$BUILD_DIR"
echo "Building tb_hash in $BUILD_DIR"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -O2 -j "${JOBS:-2}" --top-module tb_hash -Mdir "$BUILD_DIR" \
  -f "$DTX_ROOT/rtl/common.f" -f "$DTX_ROOT/rtl/stage/exact.f" \
  "$DTX_ROOT/dv/unit/hash/tb_hash.sv" >"$BUILD_DIR/build.log" 2>&1 || {
  cat "$BUILD_DIR/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

echo "Running tb_hash with seed $SEED"
"$BUILD_DIR/Vtb_hash" +seed="$SEED"
