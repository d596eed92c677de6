#!/usr/bin/env bash
# Build and run the front end unit tests
set -u

HERE="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${HERE}/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-/work/build/fe-out}"
OBJ="${BUILD_DIR}/frontend"
TESTS=(basic admission sequence buffer_full runt oversize_default oversize_small error_flag reset)
SEEDS=(1 2 3)

echo "Building front end testbench in ${OBJ}"
mkdir -p "${OBJ}"
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 -j 0 --top-module tb_front_end -Mdir "${OBJ}" \
    -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/frontend/frontend.f" \
    "${HERE}/tb_front_end.sv" > "${OBJ}/build.log" 2>&1; then
  tail -30 "${OBJ}/build.log"
  echo "0 passed, $(( ${#TESTS[@]} * ${#SEEDS[@]} )) failed"
  exit 1
fi

passed=0
failed=0
for test in "${TESTS[@]}"; do
  for seed in "${SEEDS[@]}"; do
    log="${OBJ}/${test}_${seed}.log"
    "${OBJ}/Vtb_front_end" "+TEST=${test}" "+SEED=${seed}" > "${log}" 2>&1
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
