#!/usr/bin/env bash
# Build and run the exact-match testbench
set -euo pipefail

DTX_ROOT="${DTX_ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-/work/build/exact}/exact"
SEED="${SEED:-1}"
export DTX_ROOT

mkdir -p "$BUILD_DIR"
echo "Building tb_exact in $BUILD_DIR"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -O2 -j 0 --top-module tb_exact -Mdir "$BUILD_DIR" \
  -f "$DTX_ROOT/rtl/common.f" -f "$DTX_ROOT/rtl/stage/exact.f" \
  "$DTX_ROOT/dv/unit/exact/tb_exact.sv" >"$BUILD_DIR/build.log" 2>&1 || {
  cat "$BUILD_DIR/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

echo "Running tb_exact with seed $SEED"
"$BUILD_DIR/Vtb_exact" +seed="$SEED" "$@"
