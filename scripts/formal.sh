#!/usr/bin/env bash
# Runs every SymbiYosys task in formal/ and fails unless each one ends in PASS.
# Usage: formal.sh [NAME ...], with JOBS solver processes at a time (default 2)
set -u
out=build/formal
mkdir -p "$out"
names=("$@")
if [ ${#names[@]} -eq 0 ]; then
  for file in formal/*.sby; do names+=("$(basename "$file" .sby)"); done
fi
if [ ${#names[@]} -eq 0 ]; then
  echo "no proof in formal/"
  exit 1
fi
passed=0
failed=0
for name in "${names[@]}"; do
  start=$(date +%s)
  # Give a file with a timeout option a hard limit past it, because sby has
  # hung after its own timeout fired.
  limit=$(awk '$1 == "timeout" {print $2; exit}' "formal/$name.sby")
  guard=()
  [ -n "$limit" ] && guard=(timeout -k 30 $((limit + 300)))
  (cd formal && "${guard[@]}" sby -f -j "${JOBS:-2}" --prefix "../$out/$name" "$name.sby") >"$out/$name.log" 2>&1
  rc=$?
  # every task of the file must end in PASS, and sby must exit cleanly
  status=$(awk '/ DONE \(/ {sub(/.*DONE \(/, ""); sub(/[,)].*/, ""); print}' "$out/$name.log" | sort -u | paste -sd/)
  [ "$rc" -eq 0 ] || status="${status:-ERROR} rc=$rc"
  printf '%-28s %-8s %4d s\n' "$name" "${status:-ERROR}" "$(($(date +%s) - start))"
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -E 'failed assertion|ERROR|error:' "$out/$name.log" | head -n 5
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
