#!/usr/bin/env bash
# Build the top-level testbench
#
# Usage: tb_build.sh BUILD_DIR RTL_SOURCES...
# RTL_SOURCES are the files or -f lists of one build and its units, without the shared packages
# and primitives of rtl/common.f, which this script adds ahead of the models. Pass
# +define+DTX_EGRESS among them to build the testbench around dtx_egress_top.
set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${1:?usage: tb_build.sh BUILD_DIR RTL_SOURCES...}"
shift
export DTX_ROOT="${DTX_ROOT:-$root}"
mkdir -p "$build"

echo "tb_build: verilating the testbench into $build"
verilator --binary --timing --assert \
  --timescale 1ps/1ps \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -j "${BUILD_JOBS:-$(nproc)}" \
  --top-module tb_top \
  -f "$root/rtl/common.f" \
  -f "$root/dv/model/model.f" \
  "$@" \
  -f "$root/dv/tb/tb.f" \
  -Mdir "$build" -o Vtb_top \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 ${TB_OBJCACHE:+OBJCACHE=$TB_OBJCACHE}"
echo "tb_build: $build/Vtb_top"
