#!/usr/bin/env bash
# Build and run the LPM unit testbench
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "$here/../../.." && pwd)}"
build="${BUILD_DIR:-/work/build/lpm}/lpm"
seed="${SEED:-1}"
mkdir -p "$build"

echo "run.sh: building tb_lpm in $build"
verilator --binary --timing --assert -j "${JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  --top-module tb_lpm --Mdir "$build/obj" -o tb_lpm \
  -f "$DTX_ROOT/rtl/common.f" -f "$DTX_ROOT/rtl/stage/lpm.f" \
  "$here/tb_lpm.sv" >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

echo "run.sh: running tb_lpm with seed $seed"
"$build/obj/tb_lpm" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" |
  tee "$build/run.log"
grep -q "^[0-9]* passed, 0 failed" "$build/run.log"
