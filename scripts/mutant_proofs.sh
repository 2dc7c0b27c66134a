#!/usr/bin/env bash
# Proves surviving mutants equivalent to the RTL with a SymbiYosys miter.
# Usage: mutant_proofs.sh [ID ...]
set -u
out=build/mutant_proofs
mkdir -p "$out"
ids=("$@")
[ ${#ids[@]} -eq 0 ] && ids=(m01 m06 m22)
failed=0

# The mutated copy is made from the table's row, so it follows the row's line and text.
mutate() {
  local id=$1 module=$2 target=$3
  python3 - "$id" "$module" "$target" <<'PY'
import sys
from pathlib import Path

row_id, module, target = sys.argv[1:]
rows = [line.split("\t") for line in Path("dv/mutants/mutants.tsv").read_text().splitlines()[1:]]
row = next((r for r in rows if r[0] == row_id), None)
if row is None:
    sys.exit(f"no row {row_id}")
lines = Path(row[2]).read_text().splitlines(keepends=True)
index = int(row[3]) - 1
if row[4] not in lines[index]:
    sys.exit(f"{row[2]}:{row[3]} no longer holds the old text of {row_id}")
lines[index] = lines[index].replace(row[4], row[5], 1)
text = "".join(lines).replace(f"module {module}", f"module {module}_mutant", 1)
Path(target).write_text(text)
PY
}

for id in "${ids[@]}"; do
  case $id in
    m01 | m06) module=slx_ctl proof=ctl_miter ;;
    m22) module=slx_chk proof=chk_miter ;;
    *) echo "FAIL $id has no proof"; failed=$((failed + 1)); continue ;;
  esac
  start=$(date +%s)
  if ! mutate "$id" "$module" "$out/${module}_mutant.sv"; then
    failed=$((failed + 1))
    continue
  fi
  (cd formal/mutants && sby -f --prefix "../../$out/$id" "$proof.sby") >"$out/$id.log" 2>&1
  status=$(awk '/ DONE \(/ {sub(/.*DONE \(/, ""); sub(/[,)].*/, ""); print}' "$out/$id.log" | sort -u | paste -sd/)
  printf '%-6s %-10s %-8s %4d s\n' "$id" "$proof" "${status:-ERROR}" "$(($(date +%s) - start))"
  [ "$status" = PASS ] || { failed=$((failed + 1)); grep -E 'failed|ERROR|error' "$out/$id.log" | head -n 5; }
done
exit $((failed > 0))
