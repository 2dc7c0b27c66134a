#!/usr/bin/env bash
# Runs one check, keeps its log and records PASS or FAIL with its name.
# Usage: run_check.sh NAME COMMAND...
set -u
name=$1
shift
mkdir -p build/logs
log=build/logs/$name.log
if "$@" >"$log" 2>&1; then
  echo "PASS $name" >>build/results.txt
  echo "PASS $name"
else
  echo "FAIL $name" >>build/results.txt
  echo "FAIL $name (log: $log)"
  tail -n 15 "$log"
fi
exit 0
