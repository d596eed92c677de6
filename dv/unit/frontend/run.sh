#!/usr/bin/env bash
# Build and run the front end unit tests
set -u

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${HERE}/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-${DTX_ROOT}/build/unit/frontend}"
OBJ="${BUILD_DIR}/frontend"
TESTS=(basic admission sequence buffer_full runt oversize_default oversize_small error_flag reset)
SEEDS=(1 2 3)
source "${DTX_ROOT}/scripts/unit_lib.sh"

if ! unit_build "${OBJ}" tb_front_end \
    -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/frontend/frontend.f" \
    "${HERE}/tb_front_end.sv"; then
  echo "0 passed, $(( ${#TESTS[@]} * ${#SEEDS[@]} )) failed"
  exit 3
fi

# Give every run its own initial state
passed=0
failed=0
run=0
for test in "${TESTS[@]}"; do
  for seed in "${SEEDS[@]}"; do
    run=$((run + 1))
    log="${OBJ}/${test}_${seed}.log"
    "${OBJ}/tb_front_end" "+TEST=${test}" "+SEED=${seed}" \
      +verilator+seed+"${run}" +verilator+rand+reset+2 > "${log}" 2>&1
    status=$?
    if [[ ${status} -eq 0 ]] && grep -q '^PASS$' "${log}" && ! grep -q '%Error' "${log}"; then
      passed=$((passed + 1))
      echo "PASS ${test} seed ${seed}"
    else
      failed=$((failed + 1))
      echo "FAIL ${test} seed ${seed} (${log})"
      grep -m 5 -E 'ERROR|%Error' "${log}"
    fi
  done
done

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
