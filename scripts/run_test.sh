#!/usr/bin/env bash
# Build one testbench with Verilator and run it; writes NAME.result.
set -u
run="$1" top="$2" flist="$3" args="$4" params="$5" out="$6"
build="${run%%/*}" name="${run#*/}"
dir="$out/$build/$name"
result="$out/$build/$name.result"
mkdir -p "$dir"
rm -f "$result"

# A test whose top is "cmd" runs its file-list field as a shell command.
if [ "$top" = "cmd" ]; then
  start=$(date +%s)
  TEST_DIR="$dir" bash -c "$flist" > "$dir/run.log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  grep -E '^(MEASURE|KNOWN)' "$dir/run.log" | sed "s|^|$build/$name: |"
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q '^TEST FAILED' "$dir/run.log"; then
    echo "PASS $build/$name (${secs}s)" | tee "$result"
    exit 0
  fi
  tail -10 "$dir/run.log"
  echo "FAIL $build/$name (rc $rc, ${secs}s)" | tee "$result"
  exit 1
fi

if [ -z "$top" ] || [ ! -f "$flist" ]; then
  echo "FAIL $build/$name: no testbench top or file list" | tee "$result"
  exit 1
fi

# Tests that share a testbench top and file list share one build.
key=$(echo "$top $flist $params" | md5sum | cut -c1-12)
obj="$out/$build/obj_${top}_$key"
mkdir -p "$obj"
(
  flock 9
  if [ ! -x "$obj/sim" ] || [ -n "$(find rtl dv -newer "$obj/sim" -type f | head -1)" ]; then
    rm -f "$obj/sim"
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -O1 --output-split 20000 --output-split-cfuncs 2000 \
      -Irtl -Idv -f rtl/vgv.f -f dv/check/checkers.f -f "$flist" \
      --top-module "$top" $params -Mdir "$obj" -o sim \
      -CFLAGS -O1 -j "${VERILATOR_JOBS:-0}" > "$obj/build.log" 2>&1
  fi
) 9> "$obj.lock"
if [ ! -x "$obj/sim" ]; then
  tail -20 "$obj/build.log"
  echo "FAIL $build/$name: build error" | tee "$result"
  exit 1
fi

start=$(date +%s)
"$obj/sim" +verilator+rand+reset+2 +verilator+seed+1 $args > "$dir/run.log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))
grep -E '^(MEASURE|KNOWN)' "$dir/run.log" | sed "s|^|$build/$name: |"

if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -qE '^TEST FAILED|%Error|Assertion failed' "$dir/run.log"; then
  echo "PASS $build/$name (${secs}s)" | tee "$result"
else
  grep -E 'ERROR|%Error|Assertion|FAILED' "$dir/run.log" | head -10
  echo "FAIL $build/$name (rc $rc, ${secs}s)" | tee "$result"
  exit 1
fi
