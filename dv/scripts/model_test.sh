#!/usr/bin/env bash
# Build and run the model self-tests
#
# Usage: model_test.sh BUILD_DIR
# Runs the parser model self-test and the pipeline model over every test program, and checks
# the pipeline model's outputs with Scapy when SCAPY_PYTHON names a Python that has Scapy.
set -uo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${1:?usage: model_test.sh BUILD_DIR}"
mkdir -p "$build"
export DTX_ROOT="${DTX_ROOT:-$root}"
common=(--binary --timing --assert -Wno-fatal -j "$(nproc)" -f "$root/rtl/common.f"
        "$root/dv/model/dtx_model_pkg.sv")

echo "model_test: building the parser model self-test"
verilator "${common[@]}" "$root/dv/model/dtx_parse_model_test.sv" \
  --top-module dtx_parse_model_test -Mdir "$build/parse" > "$build/parse_build.log" 2>&1 \
  || { tail -n 20 "$build/parse_build.log"; exit 1; }
echo "model_test: building the pipeline model run"
verilator "${common[@]}" "$root/dv/model/dtx_pipe_model_pkg.sv" "$root/dv/model/dtx_case_pkg.sv" \
  "$root/dv/model/dtx_pipe_model_test.sv" \
  --top-module dtx_pipe_model_test -Mdir "$build/pipe" > "$build/pipe_build.log" 2>&1 \
  || { tail -n 20 "$build/pipe_build.log"; exit 1; }

passed=0
failed=0
count() {
  local line
  line="$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$1" | tail -n 1)"
  if [ -z "$line" ]; then
    failed=$((failed + 1))
    return
  fi
  passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$line" | cut -d' ' -f3)))
}

"$build/parse/Vdtx_parse_model_test" | tee "$build/parse.log"
count "$build/parse.log"
(cd "$root" && "$build/pipe/Vdtx_pipe_model_test" +CASES=dv/tests/cases \
    +DUMP="$build/model_outputs.txt") | tee "$build/pipe.log"
count "$build/pipe.log"
if [ -n "${SCAPY_PYTHON:-}" ]; then
  "$SCAPY_PYTHON" "$root/dv/scripts/scapy_check.py" "$build/model_outputs.txt" \
    | tee "$build/scapy.log"
  count "$build/scapy.log"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
