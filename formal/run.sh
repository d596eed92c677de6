#!/usr/bin/env bash
# Run every SymbiYosys proof
set -u

DTX_ROOT="${DTX_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}"
BUILD_DIR="${BUILD_DIR:-/work/build/formal}"
export DTX_ROOT
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"

# Proof name, engine and depth as reported
proofs=(
  "reorder|abc bmc3|bounded, depth 13"
  "epoch|abc pdr|unbounded"
)

mkdir -p "$BUILD_DIR"
passed=0
failed=0

for entry in "${proofs[@]}"; do
  IFS='|' read -r name engine depth <<<"$entry"
  workdir="$BUILD_DIR/$name"
  echo "formal: $name ($engine, $depth) running"
  start=$(date +%s)

  # Stop a proof that runs past ten minutes, and count it as failed
  (cd "$DTX_ROOT/formal/$name" && timeout 600 sby -f -d "$workdir" "$name.sby" >"$BUILD_DIR/$name.log" 2>&1)
  status=$(awk '/DONE \(/ {sub(/.*DONE \(/, ""); sub(/,.*/, ""); print}' "$BUILD_DIR/$name.log" | tail -n 1)
  seconds=$(($(date +%s) - start))

  if [ "$status" = "PASS" ]; then
    echo "formal: $name PASS ($engine, $depth) in ${seconds}s"
    passed=$((passed + 1))
  else
    echo "formal: $name ${status:-TIMEOUT} ($engine, $depth) in ${seconds}s, see $BUILD_DIR/$name.log"
    grep -h "failed assertion" "$BUILD_DIR/$name.log" || true
    failed=$((failed + 1))
  fi
done

# Run the same properties as concurrent assertions in Verilator
for name in reorder epoch; do
  case "$name" in
    reorder) list="$DTX_ROOT/rtl/reorder/reorder.f" ;;
    epoch) list="$DTX_ROOT/rtl/config/config.f" ;;
  esac
  simdir="$BUILD_DIR/sim_$name"
  echo "formal: sim_$name (Verilator, concurrent assertions) running"
  if verilator --binary --timing --assert "$DTX_ROOT/rtl/lint/verilator.vlt" \
      -f "$DTX_ROOT/rtl/common.f" -f "$list" \
      "$DTX_ROOT/formal/$name/dtx_${name}_formal.sv" "$DTX_ROOT/formal/$name/sim_$name.sv" \
      --top-module "sim_$name" -Mdir "$simdir" >"$BUILD_DIR/sim_$name.build.log" 2>&1 &&
    "$simdir/Vsim_$name" >"$BUILD_DIR/sim_$name.log" 2>&1 &&
    grep -q "^[0-9]* passed, 0 failed" "$BUILD_DIR/sim_$name.log"; then
    echo "formal: sim_$name PASS ($(grep "passed," "$BUILD_DIR/sim_$name.log"))"
    passed=$((passed + 1))
  else
    echo "formal: sim_$name FAIL, see $BUILD_DIR/sim_$name.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
