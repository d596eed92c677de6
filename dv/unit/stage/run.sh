#!/usr/bin/env bash
# Build and run the stage unit testbench
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
export DTX_ROOT="$(cd "$here/../../.." && pwd)"
build="${BUILD_DIR:-$DTX_ROOT/build/unit/stage}"
seed="${SEED:-1}"
source "$DTX_ROOT/scripts/unit_lib.sh"

# Use the exact-match and hash units when they are present, else the stand-ins
if [[ -f "$DTX_ROOT/rtl/stage/exact.f" && -z "${STAGE_STUBS:-}" ]] &&
   ls "$DTX_ROOT"/rtl/stage/dtx_exact_match.sv >/dev/null 2>&1; then
  units=(-f "$DTX_ROOT/rtl/stage/exact.f")
  defines=()
  echo "run.sh: using the exact-match and hash units from rtl/stage"
else
  units=("$here/stubs/dtx_stage_hash.sv" "$here/stubs/dtx_exact_match.sv")
  defines=(+define+STAGE_STUBS)
  echo "run.sh: using the stand-in exact-match and hash units"
fi

# Share simulation code among repeated modules when the configuration file is present
sim_config=()
if [[ -f "$DTX_ROOT/rtl/lint/sim.vlt" ]]; then
  sim_config=("$DTX_ROOT/rtl/lint/sim.vlt")
fi

unit_build "$build/obj" tb_stage \
  "${defines[@]}" \
  "${sim_config[@]}" \
  -f "$DTX_ROOT/rtl/common.f" \
  "${units[@]}" \
  -f "$DTX_ROOT/rtl/stage/lpm.f" \
  -f "$DTX_ROOT/rtl/stage/stateful.f" \
  -f "$DTX_ROOT/rtl/stage/stage.f" \
  "${DTX_ROOT}/dv/unit/stateful/stateful_model_pkg.sv" "$here/stage_tb_pkg.sv" "$here/tb_stage.sv" || {
  echo "0 passed, 1 failed"
  exit 3
}

echo "run.sh: running with seed $seed"
"$build/obj/tb_stage" +verilator+seed+"$seed" +verilator+rand+reset+2 | tee "$build/run.log"
grep -q ", 0 failed" "$build/run.log"
