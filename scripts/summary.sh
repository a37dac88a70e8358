#!/usr/bin/env bash
# Count test results; a missing result counts as a failure.
pass=0 fail=0
for r in "$@"; do
  if [ -f "$r" ] && grep -q '^PASS' "$r"; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    echo "failed: ${r%.result}"
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
