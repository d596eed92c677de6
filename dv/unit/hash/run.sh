#!/usr/bin/env bash
# Build and run the stage hash testbench
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${here}/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-${DTX_ROOT}/build/unit/hash}/hash"
SEED="${SEED:-1}"
source "${DTX_ROOT}/scripts/unit_lib.sh"

unit_build "${BUILD_DIR}" tb_hash \
  -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/stage/exact.f" \
  "${here}/tb_hash.sv" || {
  echo "0 passed, 1 failed"
  exit 3
}

echo "Running tb_hash with seed ${SEED}"
"${BUILD_DIR}/tb_hash" +seed="${SEED}" +verilator+seed+"${SEED}" +verilator+rand+reset+2 "$@"
