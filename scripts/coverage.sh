#!/usr/bin/env bash
# Line and branch coverage of rtl/ over the unit, core and top-level tests.
# Usage: coverage.sh [TARGET_PERCENT]
set -uo pipefail
target=${1:-90}
jobs=${JOBS:-3}
out=build/coverage
rm -rf "$out/dat" "$out"/*.log "$out"/*.vec "$out/vec"
mkdir -p "$out/dat"
status=0

vflags=(--binary --timing --assert --coverage-line -x-assign unique -x-initial unique
  -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS -O1)

# Each run writes its own data file, and a run that fails or writes none fails the target.
run() {
  local name=$1
  shift
  if ! "$@" +verilator+coverage+file+"$out/dat/$name.dat" >"$out/$name.log" 2>&1; then
    echo "FAIL $name (log: $out/$name.log)"
    return 1
  fi
  [ -s "$out/dat/$name.dat" ] || { echo "FAIL $name wrote no coverage data"; return 1; }
  echo "ran $name"
}
export -f run
export out

# UNIT TESTBENCHES
unit_build() {
  local name=$1
  shift
  local top
  top=$(basename "$(ls dv/unit/$name/tb_*.sv | head -n 1)" .sv)
  verilator "${vflags[@]}" -f rtl/top.f -Idv/unit/$name --top-module "$top" \
    -Mdir "$out/unit_$name" -o sim "$@" dv/unit/$name/*.sv >"$out/build_unit_$name.log" 2>&1
}

# CORE AND TOP-LEVEL TESTBENCHES
core_build() {
  verilator "${vflags[@]}" -Wall -Wno-UNUSED -f rtl/common.f -f rtl/core.f dv/core/tb_slx_core.sv \
    --top-module tb_slx_core -GW=16 -GNUM_CTX=8 -Mdir "$out/core_w16" -o sim -j 2 \
    >"$out/build_core_w16.log" 2>&1
}

top_build() {
  verilator "${vflags[@]}" -Wno-WIDTH --top-module tb_slx_top -GW=64 -GNUM_CORES=2 \
    -Mdir "$out/top_c2_w64" -f rtl/top.f -f dv/top/tb.f -o sim -j 2 >"$out/build_top_c2_w64.log" 2>&1
}
export -f unit_build core_build top_build
export vflags_text="${vflags[*]}"

builds=(
  "unit_build fifo"
  "unit_build ring"
  "unit_build stage"
  "unit_build red_loop formal/slx_fv_red_props.sv formal/slx_fv_ctl_props.sv formal/slx_fv_red_bind.sv"
  "unit_build dma dv/unit/common/tb_util_pkg.sv dv/unit/common/tb_axi_mem.sv"
  "unit_build cpl dv/unit/common/tb_util_pkg.sv dv/unit/common/tb_axi_mem.sv"
  "unit_build key"
  "core_build"
  "top_build"
)
printf '%s\n' "${builds[@]}" |
  xargs -P "$jobs" -I{} bash -c 'read -ra vflags <<<"$vflags_text"; {} || { echo "FAIL build: {}"; exit 1; }' ||
  status=1
[ $status -eq 0 ] || { echo "coverage: a build failed"; exit 1; }

# RUNS
vec=$out/vec
mkdir -p "$vec"
python3 dv/model/gen_vectors.py "$vec" --seed 1 --count 200 >/dev/null || { echo "FAIL vectors"; exit 1; }
top_tests="smoke regs directed random_jobs bad_operands bad_desc read_errors write_errors
  bad_doorbell cq_full abort reset_traffic ct_compare debug_regs"
for test in $top_tests; do
  python3 dv/top/top_vectors.py --test "$test" --width 64 --seed 1 --out "$out/top_$test.vec" ||
    { echo "FAIL vectors of $test"; exit 1; }
done

{
  for name in fifo ring stage red_loop dma cpl key; do
    echo "unit_$name $out/unit_$name/sim +verilator+rand+reset+2 +verilator+seed+7"
  done
  core="$out/core_w16/sim +verilator+rand+reset+2 +SEED=1"
  echo "core_plain $core +VEC=$vec/corners_W16.txt"
  echo "core_ct $core +VEC=$vec/random_W16.txt +CT=1"
  echo "core_abort $core +VEC=$vec/corners_W16.txt +ABORT=1"
  echo "core_resets $core +VEC=$vec/corners_W16.txt +RESETS=4 +MAX=2000"
  echo "core_rerun $core +VEC=$vec/corners_W16.txt +UPSET=1 +MAX=200"
  echo "core_fault $core +VEC=$vec/corners_W16.txt +UPSET=2 +MAX=200"
  echo "core_port_fault $core +VEC=$vec/corners_W16.txt +UPSET=2 +UPSET_PORT=1 +MAX=100"
  echo "core_secret_abort $core +VEC=$vec/corners_W16.txt +SECRET=1 +ABORT=1 +MAX=200"
  for test in $top_tests; do
    echo "top_$test $out/top_c2_w64/sim +TEST=$test +VECTORS=$out/top_$test.vec +SEED=1" \
      "+verilator+seed+1 +verilator+rand+reset+2"
  done
} >"$out/runs.txt"
xargs -P "$jobs" -L 1 bash -c 'run "$@"' _ <"$out/runs.txt" || status=1

# The top-level log must also show the test's own verdict.
for test in $top_tests; do
  grep -q "^TEST $test PASS" "$out/top_$test.log" || { echo "FAIL top_$test verdict"; status=1; }
done

# MERGE AND REPORT
verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat >/dev/null || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >/dev/null || exit 1
python3 - "$out/merged.info" dv/coverage/exclusions.txt "$target" "$out/missed.txt" <<'EOF' ||
import re
import sys
from pathlib import Path

info, exclusions, target, missed_path = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4]
root = Path.cwd().resolve()

# An exclusion is FILE or FILE:LINE, then its reason.
excluded = set()
for number, text in enumerate(Path(exclusions).read_text().splitlines(), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    place, _, reason = text.partition(" ")
    if not reason.strip():
        sys.exit(f"{exclusions}:{number}: exclusion without a reason")
    excluded.add(place)

lines, branches, arms = {}, {}, {}
source = None
for text in Path(info).read_text().splitlines():
    if text.startswith("SF:"):
        path = Path(text[3:]).resolve()
        source = str(path.relative_to(root)) if path.is_relative_to(root) else str(path)
    elif text.startswith("DA:") or text.startswith("BRDA:"):
        fields = text.split(":", 1)[1].split(",")
        line, count = int(fields[0]), fields[-1]
        hit = count not in ("-", "0")
        if not source.startswith("rtl/") or source in excluded or f"{source}:{line}" in excluded:
            continue
        if text.startswith("DA:"):
            lines[(source, line)] = lines.get((source, line), False) or hit
        else:
            # Arms of one line are told apart by their order in the record.
            arm = arms.get((source, line), 0)
            arms[(source, line)] = arm + 1
            branches[(source, line, arm)] = branches.get((source, line, arm), False) or hit
    elif text.startswith("end_of_record"):
        source = None
        arms = {}
    elif not re.match(r"(TN|FN|FNDA|FNF|FNH|LF|LH|BRF|BRH):", text) and text.strip():
        sys.exit(f"unparsed line in {info}: {text}")

if not lines:
    sys.exit("no RTL line points in the coverage data")

# A module that no test reached has no points at all, so it fails here.
seen = {source for source, _ in lines}
unseen = [str(p) for p in sorted(Path("rtl").rglob("*.sv"))
          if re.search(r"^\s*module\b", p.read_text(), re.M) and str(p) not in seen | excluded]
if unseen:
    sys.exit("modules without coverage data: " + " ".join(unseen))
missed = sorted(k for k, hit in {**lines, **branches}.items() if not hit)
Path(missed_path).write_text("".join(f"{point[0]}:{point[1]}\n" for point in missed))
line_share = 100.0 * sum(lines.values()) / len(lines)
branch_share = 100.0 * sum(branches.values()) / max(len(branches), 1)
total = 100.0 * (sum(lines.values()) + sum(branches.values())) / (len(lines) + len(branches))
print(f"lines    {sum(lines.values())} of {len(lines)}, {line_share:.2f}%")
print(f"branches {sum(branches.values())} of {len(branches)}, {branch_share:.2f}%")
print(f"total    {total:.2f}% (target {target:.0f}%), misses in {missed_path}")
sys.exit(0 if line_share >= target and branch_share >= target else 1)
EOF
  status=1
exit $status
