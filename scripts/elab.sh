#!/usr/bin/env bash
# Elaborate the design in Yosys and fail on latches, loops, undriven or
# multiply driven nets.
set -u
build="$1" params="$2" out="$3"
log="$out/$build.log"
gparams=$(echo "$params" | sed 's/-G\([A-Z0-9_]*\)=\([0-9]*\)/-G \1=\2/g')
yosys -q -l "$log" -p "read_slang -f rtl/vgv.f --top vgv_top $gparams; hierarchy -top vgv_top; proc; flatten; opt_clean; check -assert; select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr" > /dev/null 2>&1
rc=$?
if [ $rc -ne 0 ]; then
  grep -iE 'warning|error|latch|loop|driver' "$log" | head -30
  echo "elab $build: FAILED"
  exit 1
fi
echo "elab $build: clean"
