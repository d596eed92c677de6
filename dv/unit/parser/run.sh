#!/usr/bin/env bash
# Build the parser testbench once and run every test and seed
set -u
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
export DTX_ROOT="${DTX_ROOT:-$(cd "${here}/../../.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-${DTX_ROOT}/build/unit/parser}"
source "${DTX_ROOT}/scripts/unit_lib.sh"

defines=()
sources=()
model="${DTX_ROOT}/dv/model/dtx_model_pkg.sv"
if [ -f "${model}" ]; then
  defines+=(+define+DTX_HAVE_MODEL)
  sources+=("${model}")
  echo "parser: using reference model ${model}"
else
  echo "parser: reference model not found, random tests will fail"
fi

if ! unit_build "${BUILD_DIR}/obj" tb_parser \
    +incdir+"${here}" "${defines[@]}" \
    "${DTX_ROOT}/rtl/lint/sim.vlt" \
    -f "${DTX_ROOT}/rtl/common.f" -f "${DTX_ROOT}/rtl/parser/parser.f" \
    "${sources[@]}" "${here}/tb_parser_pkg.sv" "${here}/tb_parser.sv"; then
  echo "0 passed, 1 failed"
  exit 3
fi

tests=(eth_ipv4_udp frame64 end_at_packet_end truncated runt ternary_miss ipv4_ihl_low
       ipv4_options tcp_options mpls_stack tunnel depth hdr_256 hdr_cross_256 late_beat
       reset)
runs=()
for t in "${tests[@]}"; do
  runs+=("${t}:1" "${t}:2")
done
for seed in 1 2 3; do
  runs+=("dual_epoch:${seed}")
done
for seed in 1 2 3 4 5; do
  runs+=("random:${seed}")
done
runs+=("cases:1" "cases:2" "throughput:1")

passed=0
failed=0
for run in "${runs[@]}"; do
  name="${run%%:*}"
  seed="${run##*:}"
  log="${BUILD_DIR}/${name}_${seed}.log"
  "${BUILD_DIR}/obj/tb_parser" +TEST="${name}" +SEED="${seed}" \
      +CASES="${DTX_ROOT}/dv/tests/cases" \
      +verilator+seed+"${seed}" +verilator+rand+reset+2 > "${log}" 2>&1
  if grep -q "^PASS ${name}" "${log}" && ! grep -q "%Error\|Assertion failed" "${log}"; then
    passed=$((passed + 1))
    echo "parser: ${name} seed ${seed} passed"
  else
    failed=$((failed + 1))
    echo "parser: ${name} seed ${seed} FAILED (${log})"
    grep -m 5 "ERROR\|%Error\|Assertion\|FAIL" "${log}" | sed 's/^/    /'
  fi
done
echo "${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
