#!/usr/bin/env bash
# Build and run the configuration unit tests
set -u

DTX_ROOT=${DTX_ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}
BUILD_DIR=${BUILD_DIR:-/work/build/ctl}
export DTX_ROOT
HERE=$(cd "$(dirname "$0")" && pwd)
OUT=$BUILD_DIR/config
mkdir -p "$OUT"

passed=0
failed=0

# Check the C register header against the package
echo "== register header check"
if python3 "$HERE/check_regs_header.py" "$DTX_ROOT/rtl/pkg/dtx_reg_pkg.sv" "$DTX_ROOT/sw/dtx_regs.h"; then
  passed=$((passed + 1))
else
  failed=$((failed + 1))
fi

echo "== building tb_dtx_config in $OUT"
if ! verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    -f "$DTX_ROOT/rtl/common.f" -f "$DTX_ROOT/rtl/config/config.f" \
    "$HERE/tb_dtx_config.sv" --top-module tb_dtx_config \
    --Mdir "$OUT/obj" -o tb_dtx_config >"$OUT/build.log" 2>&1; then
  tail -30 "$OUT/build.log"
  echo "build failed"
  echo "$passed passed, $((failed + 1)) failed"
  exit 1
fi

echo "== running tb_dtx_config"
"$OUT/obj/tb_dtx_config" +verilator+seed+${SEED:-1} +verilator+rand+reset+2 "$@" | tee "$OUT/run.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$OUT/run.log" | tail -1)
if [ -n "$summary" ]; then
  passed=$((passed + $(echo "$summary" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$summary" | cut -d' ' -f3)))
else
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
