#!/usr/bin/env bash
# Build and run the LPM unit testbench
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${here}/../../.." && pwd)}"
build="${BUILD_DIR:-${DTX_ROOT}/build/unit/lpm}/lpm"
seed="${SEED:-1}"
source "${DTX_ROOT}/scripts/unit_lib.sh"

unit_build "${build}/obj" tb_lpm \
  -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/stage/lpm.f" \
  "${here}/tb_lpm.sv" || {
  echo "0 passed, 1 failed"
  exit 3
}

echo "run.sh: running tb_lpm with seed ${seed}"
"${build}/obj/tb_lpm" +seed="${seed}" +verilator+seed+"${seed}" +verilator+rand+reset+2 "$@" |
  tee "${build}/run.log"
grep -q "^[0-9]* passed, 0 failed" "${build}/run.log"
