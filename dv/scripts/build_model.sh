#!/usr/bin/env bash
# Build a Verilator model once per top, file list, defines and sources.
#
#   dv/scripts/build_model.sh LOG TOP FILE_LIST [+define+...]
#
# Run from the source tree. Prints the model's folder, which holds the
# executable sim alone, and the file coverage when the model counts coverage.
# The default build in the reduced configuration is the one that make coverage
# measures, so its model is built with coverage and every test on that build
# runs on it, which saves a second build of the largest model.
# BUILD is the build folder (default build). VERILATOR_JOBS and TOP_MODEL_JOBS
# set the compile jobs. The build output goes to LOG.
set -uo pipefail

log=${1:?usage: build_model.sh LOG TOP FILE_LIST [+define+...]}
top=${2:?usage: build_model.sh LOG TOP FILE_LIST [+define+...]}
flist=${3:?usage: build_model.sh LOG TOP FILE_LIST [+define+...]}
shift 3
define_args=("$@")
build=${BUILD:-build}
[[ $build == /* ]] || build=$PWD/$build

coverage=0
[[ "$top $flist ${define_args[*]}" == "rhm_tb dv/top/rhm_tb_full.f +define+RHM_CFG_REDUCED" ]] &&
  coverage=1

command -v verilator >/dev/null || { echo "error: verilator not found on PATH" >&2; exit 1; }
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_SLOPPINESS=pch_defines,time_macros
fi

key=$({
  echo "$top $flist ${define_args[*]} coverage=$coverage"
  find rtl dv syn/models -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.c' \
    -o -name '*.h' -o -name '*.vlt' \) -print0 | sort -z | xargs -0 cat
} | sha1sum | cut -c1-16)
model=$build/models/$top-$key
mkdir -p "$model"

# Verilate and compile in one make, so that the long files start first and
# the rest fill the other jobs. Every test task is inlined into the
# testbench's initial process, one coroutine that alone took most of an -O2
# build and little of the run time, so the files that hold it are compiled at
# -O0 and without the precompiled header, whose flags must match. So is a file
# with a function of over 20,000 lines, which Verilator cannot split (an
# always block of the quarantine testbench became one of 125,000 lines and did
# not finish at -O2 in half an hour). The code that runs once at start (the
# __Slow files) is compiled at -O0 as well, because the constructor of a
# top-level model took a minute at -O2. A unit testbench runs for seconds, so
# its model is compiled at -O1, which builds faster than -O2 and runs nearly
# as fast (-O0 ran five times slower).
# Within make -j, and unless VERILATOR_JOBS is set, a unit model takes its
# compile jobs from make's pool. A top-level model takes TOP_MODEL_JOBS of its
# own instead, because every top-level Verilator run waits for it.
compile() {
  local obj=$1 unoptimized header=V${top}__pch.h jobs=${VERILATOR_JOBS:-2} parallel fast=-O1
  local coverage_args=()
  # A unit model is built without logic deduplication, which took nine
  # tenths of the three minutes that Verilator spent on the mitigation
  # queue's testbench. It saves nothing on the top level.
  local unit_args=(-fno-dedup)
  if [[ $top == rhm_tb ]]; then
    jobs=${TOP_MODEL_JOBS:-$jobs}
    fast=-O2
    unit_args=()
  fi
  ((coverage)) && coverage_args=(--coverage-line --coverage-user)
  parallel=(-j "$jobs")
  if [[ $top != rhm_tb && -z ${VERILATOR_JOBS:-} && ${MAKEFLAGS:-} == *jobserver-auth=* ]]; then
    parallel=()
  fi
  verilator --cc --exe --main --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
    "${unit_args[@]}" "${coverage_args[@]}" --output-split 5000 --output-split-cfuncs 500 \
    --top-module "$top" -f "$flist" "${define_args[@]}" -Mdir "$obj" -o sim || return 1
  unoptimized=$({
    grep -l '___eval_initial__TOP__Vtiming' "$obj"/*.cpp
    awk '/^[A-Za-z].*\) *\{$/ {start = FNR}
      /^\}/ {if (start && FNR - start > 20000) {print FILENAME; nextfile} start = 0}' "$obj"/*.cpp
  } | sort -u | xargs -r -n 1 basename | sed 's/\.cpp$/.o/' | tr '\n' ' ')
  {
    echo "OPT_FAST = $fast"
    echo "OPT_SLOW = -O0"
    echo "OPT_GLOBAL = $fast"
    if [[ -n $unoptimized ]]; then
      echo "$unoptimized: private OPT_FAST = -O0"
      echo "$unoptimized: private VK_PCH_I_FAST = -include $header"
    fi
  } >"$obj/options.mk"
  make -C "$obj" -f "V$top.mk" -f options.mk "${parallel[@]}"
}

# One build at a time per model: a test that finds the model being built
# waits for it
exec 9>"$model.lock"
flock 9
if [[ ! -x $model/sim ]]; then
  rm -rf "$model/obj"
  if ! compile "$model/obj" >"$log" 2>&1; then
    echo "error: build of $top on $flist failed, see $log" >&2
    exit 1
  fi
  mv "$model/obj/sim" "$model/sim"
  strip "$model/sim"
  rm -rf "$model/obj"
  ((coverage)) && touch "$model/coverage"
fi
echo "$model"
