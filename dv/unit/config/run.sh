#!/usr/bin/env bash
# Build and run the configuration unit tests
set -u

DTX_ROOT=${DTX_ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}
BUILD_DIR=${BUILD_DIR:-$DTX_ROOT/build/unit/config}
export DTX_ROOT
HERE=$(cd "$(dirname "$0")" && pwd)
source "$DTX_ROOT/scripts/unit_lib.sh"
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

if ! unit_build "$OUT/obj" tb_dtx_config --timescale 1ns/1ps \
    -f "$DTX_ROOT/rtl/common.f" -f "$DTX_ROOT/rtl/config/config.f" \
    "$HERE/tb_dtx_config.sv"; then
  echo "$passed passed, $((failed + 1)) failed"
  exit 3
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
