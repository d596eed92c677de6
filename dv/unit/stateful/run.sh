#!/usr/bin/env bash
# Build and run the stateful memory testbench
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${here}/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-${DTX_ROOT}/build/unit/stateful}"
SEED="${SEED:-1}"
source "${DTX_ROOT}/scripts/unit_lib.sh"

unit_build "${BUILD_DIR}/obj" tb_stateful --timescale 1ns/1ps \
  -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/stage/stateful.f" \
  "${DTX_ROOT}/formal/stateful/dtx_stateful_formal.sv" \
  "${here}/stateful_model_pkg.sv" "${here}/tb_stateful.sv" || {
  echo "0 passed, 1 failed"
  exit 3
}

echo "run.sh: running with seed ${SEED}"
status=0
"${BUILD_DIR}/obj/tb_stateful" +verilator+seed+"${SEED}" +verilator+rand+reset+2 "$@" |
  tee "${BUILD_DIR}/run.log" || status=1

# Count the test that an assertion stopped as failed
if ! grep -q "^[0-9]* passed, 0 failed" "${BUILD_DIR}/run.log"; then
  if ! grep -q "^[0-9]* passed, [0-9]* failed" "${BUILD_DIR}/run.log"; then
    passed=$(grep -c ": passed (" "${BUILD_DIR}/run.log" || true)
    failed=$(grep -c ": FAILED (" "${BUILD_DIR}/run.log" || true)
    echo "${passed} passed, $((failed + 1)) failed"
  fi
  status=1
fi
exit "${status}"
