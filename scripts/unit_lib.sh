# Unit testbench build steps

: "${DTX_ROOT:?DTX_ROOT must be set}"
BUILD_JOBS="${BUILD_JOBS:-2}"
UNIT_OPT="${UNIT_OPT:--O1}"

# Share object files between builds through ccache when it is installed
if command -v ccache >/dev/null 2>&1; then
  export CCACHE_DIR="${CCACHE_DIR:-${BUILD:-${DTX_ROOT}/build}/ccache}"
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime"
  UNIT_OBJCACHE="OBJCACHE=ccache"
else
  UNIT_OBJCACHE=""
fi

# Build one testbench with random initial state: unit_build OUT TOP ARGS...
#
# Verilator runs from the tree root with relative paths, because generated code embeds source
# names, and copies of the tree (mutant runs) then hit the same ccache entries.
unit_build() {
  local out="$1"
  local top="$2"
  shift 2
  local root="${DTX_ROOT%/}"
  local args=("${@//${root}\//}")
  local start="${SECONDS}"

  mkdir -p "${out}"
  echo "${top}: building in ${out}"
  if ! (cd "${root}" && DTX_ROOT=. verilator --binary --timing --assert \
      -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      -j "${BUILD_JOBS}" \
      -MAKEFLAGS "OPT_FAST=${UNIT_OPT} OPT_GLOBAL=${UNIT_OPT} OPT_SLOW=-O0 ${UNIT_OBJCACHE}" \
      --top-module "${top}" --Mdir "${out}" -o "${top}" \
      "${args[@]}") >"${out}/build.log" 2>&1; then
    tail -n 40 "${out}/build.log"
    echo "${top}: build failed"
    return 3
  fi
  echo "${top}: built in $((SECONDS - start)) s"
}
