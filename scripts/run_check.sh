#!/usr/bin/env bash
# Runs one check, keeps its log and records PASS or FAIL with its name.
# Usage: run_check.sh NAME COMMAND...
# The elapsed seconds of each check go to build/times.txt.
set -u
name=$1
shift
mkdir -p build/logs
log=build/logs/$name.log
start=$(date +%s)
if "$@" >"$log" 2>&1; then
  result=PASS
else
  result=FAIL
fi
seconds=$(($(date +%s) - start))
echo "$result $name" >>build/results.txt
echo "$name $seconds" >>build/times.txt
echo "$result $name (${seconds} s)"
[ "$result" = PASS ] || {
  echo "log: $log"
  tail -n 15 "$log"
}
exit 0
