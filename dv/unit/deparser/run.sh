#!/usr/bin/env bash
# Build and run the deparser unit testbench
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${here}/../../.." && pwd)}"
build="${BUILD_DIR:-${DTX_ROOT}/build/unit/deparser}"
seed="${SEED:-1}"

# Compile without optimisation because the build takes far longer than the run
UNIT_OPT="${UNIT_OPT:--O0}"
source "${DTX_ROOT}/scripts/unit_lib.sh"

unit_build "${build}/obj" dtx_deparser_tb --timescale 1ns/1ps \
  -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/deparser/deparser.f" \
  "${here}/dtx_deparser_ref_pkg.sv" "${here}/dtx_deparser_tb.sv" || {
  echo "0 passed, 1 failed"
  exit 3
}

echo "running seed ${seed}"
log="${build}/run.log"
set +e
"${build}/obj/dtx_deparser_tb" +seed="${seed}" ${TEST:+"+test=${TEST}"} +verilator+rand+reset+2 +verilator+seed+"${seed}" | tee "${log}"
status=${PIPESTATUS[0]}
set -e
summary="$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "${log}" | tail -1 || true)"
if [[ -z "${summary}" ]]; then
  echo "0 passed, 1 failed"
  exit 1
fi
failed="$(echo "${summary}" | sed -E 's/.* ([0-9]+) failed/\1/')"
if [[ "${status}" -ne 0 || "${failed}" -ne 0 ]]; then
  exit 1
fi
