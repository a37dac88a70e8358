#!/usr/bin/env bash
# Build one testbench of one build with Verilator: build_bench.sh TOP FLIST PARAMS DIR
set -u
top="$1" flist="$2" params="$3" dir="$4"
mkdir -p "$dir"
log="$dir/build.log"

# Coverage counters on the RTL and the cover points of the checkers
cover=""
if [ "${COVERAGE:-1}" = 1 ]; then
  cover="--coverage-line --coverage-user dv/coverage/coverage.vlt"
fi

# Up to date when no source is newer than the binary and the options match
if [ -x "$dir/sim" ] && [ -z "$(find rtl dv -newer "$dir/sim" -type f | head -1)" ] &&
  [ "$(cat "$dir/options" 2> /dev/null)" = "$params $cover" ]; then
  exit 0
fi
rm -f "$dir/sim" "$dir/build.secs"
echo "$params $cover" > "$dir/options"
start=$(date +%s)

if [ ! -f "$flist" ]; then
  echo "no file list $flist" > "$log"
  exit 0
fi

# Verilate here, then compile the C++ under the calling make, so that every
# compile job of every bench shares one job pool. Without a calling make the
# compile takes VERILATOR_JOBS or every core.
verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -O1 --output-split 20000 --output-split-cfuncs 2000 \
  $cover -Irtl -Idv -f rtl/vgv.f -f dv/check/checkers.f -f "$flist" \
  --top-module "$top" $params -Mdir "$dir" -o sim > "$log" 2>&1 || exit 0

jobs="-j${VERILATOR_JOBS:-$(nproc)}"
case "${MAKEFLAGS:-}" in *jobserver*) jobs="" ;; esac

# Every bench compiles the same runtime, and a mutant copy compiles mostly the
# same bench again, so compiles go through ccache where it is installed.
cache=""
if command -v ccache > /dev/null; then
  cache="OBJCACHE=ccache"
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
make -s -C "$dir" -f "V$top.mk" $jobs $cache VM_PARALLEL_BUILDS=1 \
  OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> "$log" 2>&1 || rm -f "$dir/sim"

[ -x "$dir/sim" ] && echo $(( $(date +%s) - start )) > "$dir/build.secs"

# The runs need the binary only. Precompiled headers, objects and the archive
# take about 80% of a bench folder, and ccache gives them back on a rebuild.
[ -x "$dir/sim" ] && rm -f "$dir"/*.gch "$dir"/*.o "$dir"/*.a
exit 0
