#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops, undriven or multiply driven nets
set -eu
top="$1"
out="${BUILD}/elab/${top}"
mkdir -p "${out}"
export TMPDIR=/tmp
echo "elab: reading dtx_${top}_top"
yosys -q -l "${out}/yosys.log" -p "
  read_slang -DSYNTHESIS -f ${DTX_ROOT}/rtl/${top}.f --top dtx_${top}_top;
  hierarchy -check -top dtx_${top}_top;
  proc;
  tee -o ${out}/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  flatten;
  opt_clean;
  tee -o ${out}/check.txt check -assert;
"
echo "elab: dtx_${top}_top has no latch, loop, undriven or multiply driven net"
