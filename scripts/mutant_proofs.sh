#!/usr/bin/env bash
# Proves surviving mutants equivalent to the RTL with a SymbiYosys miter.
# Usage: mutant_proofs.sh ID...
set -u
out=build/mutant_proofs
mkdir -p "$out"
[ $# -gt 0 ] || { echo "usage: mutant_proofs.sh ID..."; exit 1; }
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
Path(target).parent.mkdir(parents=True, exist_ok=True)
Path(target).write_text(text)
PY
}

# A row in a submodule is proved through its parent. The parent's copy
# takes the module name with _mutant and instantiates the mutated submodule.
enclose() {
  local parent=$1 module=$2 target=$3 name
  name=$(basename "$parent" .sv)
  sed -e "s/^module $name /module ${name}_mutant /" -e "s/^\( *\)$module #(/\1${module}_mutant #(/" \
    "$parent" >"$target/${name}_mutant.sv"
  [ "$(grep -cE "^module ${name}_mutant |^ *${module}_mutant #\(" "$target/${name}_mutant.sv")" = 2 ] ||
    { echo "$parent has no single instance of $module"; return 1; }
}

for id in "$@"; do
  parent=
  case $id in
    m01 | m06) module=slx_ctl proof=ctl_miter ;;
    m04) module=slx_cpl_writer proof=cpl_miter parent=rtl/top/slx_cpl.sv ;;
    m22) module=slx_chk proof=chk_miter ;;
    m70) module=slx_key proof=key_miter ;;
    *) echo "FAIL $id has no proof"; failed=$((failed + 1)); continue ;;
  esac
  start=$(date +%s)
  if ! mutate "$id" "$module" "$out/$id.src/${module}_mutant.sv" ||
    { [ -n "$parent" ] && ! enclose "$parent" "$module" "$out/$id.src"; }; then
    failed=$((failed + 1))
    continue
  fi

  # Each row gets its own copy of the proof file, so rows can run at once.
  # The copy sits as deep as formal/mutants, so the RTL paths still hold.
  sed -e "s#^slx_fv_#../../formal/mutants/slx_fv_#" -e "s#^\(slx_[a-z_]*_mutant\.sv\)\$#$id.src/\1#" \
    "formal/mutants/$proof.sby" >"$out/$id.sby"
  limit=$(awk '$1 == "timeout" {print $2; exit}' "$out/$id.sby")
  guard=()
  [ -n "$limit" ] && guard=(timeout -k 30 $((limit + 300)))
  (cd "$out" && "${guard[@]}" sby -f --prefix "$id" "$id.sby") >"$out/$id.log" 2>&1
  status=$(awk '/ DONE \(/ {sub(/.*DONE \(/, ""); sub(/[,)].*/, ""); print}' "$out/$id.log" | sort -u | paste -sd/)
  printf '%-6s %-10s %-8s %4d s\n' "$id" "$proof" "${status:-ERROR}" "$(($(date +%s) - start))"
  [ "$status" = PASS ] || { failed=$((failed + 1)); grep -E 'failed|ERROR|error' "$out/$id.log" | head -n 5; }
done
exit $((failed > 0))
