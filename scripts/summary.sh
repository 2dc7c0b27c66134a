#!/usr/bin/env bash
# Counts the recorded checks. A failing check that the known-issues list
# names as ``check:NAME`` is reported but does not fail the run, except
# under --strict, where the checks named after it must also be recorded.
set -u
results=build/results.txt
strict=0
if [ "${1:-}" = --strict ]; then
  strict=1
  shift
fi
if [ ! -s "$results" ]; then
  echo "no check was recorded"
  echo "0 passed, 1 failed"
  exit 1
fi
known=""
[ "$strict" -eq 1 ] || known=$(grep -o 'check:[A-Za-z0-9_.-]*' doc/known_issues.rst | sed 's/check://' | sort -u)
passed=0
failed=0
expected=0
for name in $(awk '$1 == "PASS" {print $2}' "$results"); do passed=$((passed + 1)); done
for name in $(awk '$1 == "FAIL" {print $2}' "$results"); do
  if echo "$known" | grep -qx "$name"; then
    echo "known failure: $name"
    expected=$((expected + 1))
  else
    echo "failed: $name"
    failed=$((failed + 1))
  fi
done

# A check that could not record its result
for name in "$@"; do
  if ! awk -v name="$name" '$2 == name { found = 1 } END { exit !found }' "$results"; then
    echo "not recorded: $name"
    failed=$((failed + 1))
  fi
done

[ "$strict" -eq 1 ] || echo "$expected known failures listed in doc/known_issues.rst"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
