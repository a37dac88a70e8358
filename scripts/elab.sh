#!/usr/bin/env bash
# Elaborate the design in Yosys and fail on latches, combinational loops,
# undriven or multiply driven nets.
set -u
build="$1" params="$2" out="$3"
log="$out/$build.log"
netlist="$out/$build.il"
gparams=$(echo "$params" | sed 's/-G\([A-Z0-9_]*\)=\([0-9]*\)/-G \1=\2/g')
yosys -q -l "$log" -p "read_slang -f rtl/vgv.f --top vgv_top $gparams; hierarchy -top vgv_top; \
  write_rtlil $netlist; proc; flatten; opt_clean; check -assert; \
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr" > /dev/null 2>&1
rc=$?

# The slang front end ties a net with no driver to a buffer of x
undriven=$(awk '/^ *cell \$buf /{buf=1; next} buf && /connect \\A [0-9]+'"'"'x+$/{n++} /^ *end$/{buf=0} END{print n+0}' "$netlist" 2>/dev/null || echo missing)

if [ $rc -ne 0 ] || [ "$undriven" != "0" ]; then
  grep -iE 'warning|error|latch|loop|driver' "$log" | head -30
  [ "$undriven" != "0" ] && echo "undriven nets: $undriven"
  echo "elab $build: FAILED"
  exit 1
fi
echo "elab $build: clean"
