#!/usr/bin/env bash
# Count test results and list the time of every bench build and test run.
# A missing result counts as a failure. A failing test listed in
# dv/known_failures.txt is reported as a known issue instead.
pass=0 fail=0 known=0
times=$(mktemp)
trap 'rm -f "$times"' EXIT

for r in "$@"; do
  run=${r%.result}
  run="$(basename "$(dirname "$run")")/$(basename "$run")"
  if [ -f "$r" ]; then
    secs=$(sed -nE 's/.*[ (]([0-9]+)s\)$/\1/p' "$r")
    echo "${secs:-0} test $run" >> "$times"
  fi
  if [ -f "$r" ] && grep -q '^PASS' "$r"; then
    pass=$((pass + 1))
  elif grep -qE "^${run}[[:space:]]" dv/known_failures.txt 2> /dev/null; then
    known=$((known + 1))
    echo "known failure: $run ($(grep -E "^${run}[[:space:]]" dv/known_failures.txt | cut -f2-))"
  else
    fail=$((fail + 1))
    echo "failed: $run"
  fi
done

# Bench builds next to the results, timed by scripts/build_bench.sh
for r in "$@"; do dirname "$r"; done | sort -u | while read -r dir; do
  for secs in "$dir"/bench_*/build.secs; do
    [ -f "$secs" ] || continue
    bench=$(basename "$(dirname "$secs")")
    echo "$(cat "$secs") build $(basename "$dir")/${bench#bench_}" >> "$times"
  done
done

if [ -s "$times" ]; then
  echo "times in seconds:"
  sort -k2,2 -k3,3 "$times" | awk '{ printf "  %5d  %s %s\n", $1, $2, $3 }'
  echo "slowest:"
  sort -rn "$times" | head -8 | awk '{ printf "  %5d  %s %s\n", $1, $2, $3 }'
fi
echo "known failures, listed in the README: $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
