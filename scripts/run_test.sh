#!/usr/bin/env bash
# Run one test from its prebuilt testbench: run_test.sh BUILD/NAME TOP FLIST ARGS POST OUT
# A test whose top is "cmd" runs FLIST as a shell command instead.
set -u
run="$1" top="$2" flist="$3" args="$4" post="$5" out="$6"
build="${run%%/*}" name="${run#*/}"
dir="$out/$build/$name"
result="$out/$build/$name.result"
bench="$out/$build/bench_$top"
mkdir -p "$dir"
rm -f "$result" "$dir/coverage.dat"
timeout="${TEST_TIMEOUT:-1800}"

if [ "$top" != "cmd" ] && [ ! -x "$bench/sim" ]; then
  tail -20 "$bench/build.log" 2> /dev/null
  echo "FAIL $build/$name (build error, 0s)" | tee "$result"
  exit 1
fi

start=$(date +%s)
if [ "$top" = "cmd" ]; then
  TEST_DIR="$dir" timeout "$timeout" bash -c "$flist" > "$dir/run.log" 2>&1
else
  timeout "$timeout" "$bench/sim" +verilator+rand+reset+2 +verilator+seed+1 \
    +verilator+coverage+file+"$dir/coverage.dat" ${args//\$TEST_DIR/$dir} > "$dir/run.log" 2>&1
fi
rc=$?
if [ $rc -eq 0 ] && [ -n "$post" ]; then
  TEST_DIR="$dir" timeout "$timeout" bash -c "$post" >> "$dir/run.log" 2>&1
  rc=$?
fi
secs=$(( $(date +%s) - start ))
grep -E '^(MEASURE|KNOWN)' "$dir/run.log" | sed "s|^|$build/$name: |"

if [ $rc -eq 124 ]; then
  echo "FAIL $build/$name (time-out after ${timeout}s)" | tee "$result"
  exit 1
fi
if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" &&
  ! grep -qE '^TEST FAILED|%Error|Assertion failed' "$dir/run.log"; then
  echo "PASS $build/$name (${secs}s)" | tee "$result"
  exit 0
fi
grep -E 'ERROR|%Error|Assertion|FAILED' "$dir/run.log" | head -10
echo "FAIL $build/$name (rc $rc, ${secs}s)" | tee "$result"
exit 1
