#!/usr/bin/env bash
# Count test results. A missing result counts as a failure. A failing test
# listed in dv/known_failures.txt is reported as a known issue instead.
pass=0 fail=0 known=0
for r in "$@"; do
  run=${r%.result}
  run="$(basename "$(dirname "$run")")/$(basename "$run")"
  if [ -f "$r" ] && grep -q '^PASS' "$r"; then
    pass=$((pass + 1))
  elif grep -qE "^${run}[[:space:]]" dv/known_failures.txt 2>/dev/null; then
    known=$((known + 1))
    echo "known failure: $run ($(grep -E "^${run}[[:space:]]" dv/known_failures.txt | cut -f2-))"
  else
    fail=$((fail + 1))
    echo "failed: $run"
  fi
done
echo "known failures, listed in the README: $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
