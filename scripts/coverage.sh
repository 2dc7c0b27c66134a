#!/usr/bin/env bash
# Merges the coverage data of a COVERAGE=1 test run and checks it against the target.
# Usage: coverage.sh [TARGET_PERCENT]
set -uo pipefail
target=${1:-90}
out=build/coverage

[ -s "$out/expected.txt" ] || { echo "no run was recorded in $out/expected.txt"; exit 1; }
missing=0
while read -r name; do
  [ -s "$out/dat/$name.dat" ] || { echo "no coverage data from $name"; missing=1; }
done < <(sort -u "$out/expected.txt")
[ $missing -eq 0 ] || exit 1

verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat || exit 1

python3 - "$out/merged.dat" dv/coverage/exclusions.txt "$target" "$out/missed.txt" <<'EOF'
import re
import sys
from pathlib import Path

data, exclusions, target, missed_path = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4]
root = Path.cwd().resolve()

# EXCLUSIONS
# A line holds FILE, FILE:LINE, FILE:FIRST-LAST or cover:NAME, then the reason.
files, ranges, bins, used = set(), [], set(), set()
for number, text in enumerate(Path(exclusions).read_text().splitlines(), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    place, _, reason = text.partition(" ")
    if not reason.strip():
        sys.exit(f"{exclusions}:{number}: exclusion without a reason")
    if place.startswith("cover:"):
        bins.add(place[6:])
        continue
    match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", place)
    if not match:
        sys.exit(f"{exclusions}:{number}: unparsed place {place}")
    path, first, last = match.groups()
    if first is None:
        files.add(path)
    else:
        ranges.append((path, int(first), int(last or first)))


def excluded(source, line):
    return source in files or any(p == source and a <= line <= b for p, a, b in ranges)


def relative(path):
    resolved = (root / path).resolve()
    return str(resolved.relative_to(root)) if resolved.is_relative_to(root) else path


def spans(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


# POINTS
# Line and branch points are merged over instances and builds: a point is
# hit when any instance of its module hit it in any run.
lines, branches, covers = {}, {}, {}
for number, text in enumerate(Path(data).read_text().splitlines(), 1):
    if not text.strip() or text.startswith("# SystemC::Coverage"):
        continue
    match = re.fullmatch(r"C '(.*)' (\d+)", text)
    if not match:
        sys.exit(f"{data}:{number}: unparsed line")
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    count = int(match.group(2))
    kind = fields.get("t")
    if kind not in ("line", "branch", "covergroup", "user"):
        sys.exit(f"{data}:{number}: unknown point type {kind}")
    source = relative(fields.get("f", ""))
    if kind == "covergroup":
        name = fields["h"]
        covers[name] = covers.get(name, 0) + count
        continue
    if not source.startswith("rtl/"):
        continue
    if kind == "user":
        # A cover property of the RTL, named by its file and label.
        name = f"{source}:{fields['o']}"
        covers[name] = covers.get(name, 0) + count
        continue
    line = int(fields["l"])
    if kind == "line":
        for covered in spans(fields.get("S", str(line))):
            if not excluded(source, covered):
                lines[(source, covered)] = lines.get((source, covered), 0) + count
    elif not excluded(source, line):
        key = (source, line, fields.get("n", ""), fields.get("o", ""))
        branches[key] = branches.get(key, 0) + count

if not lines:
    sys.exit("no RTL line points in the coverage data")

# A module that no run reached has no points at all, so it fails here.
seen = {key[0] for key in lines} | {key[0] for key in branches}
unseen = [str(p) for p in sorted(Path("rtl").rglob("*.sv"))
          if re.search(r"^\s*module\b", p.read_text(), re.M) and str(p) not in seen | files]
if unseen:
    sys.exit("modules without coverage data: " + " ".join(unseen))

stale = sorted(bins - set(covers))
if stale:
    sys.exit("excluded cover bins not in the data: " + " ".join(stale))

# REPORT
missed = [f"line {s}:{l}" for (s, l), c in sorted(lines.items()) if c == 0]
missed += [f"branch {s}:{l} {o} col {n}" for (s, l, n, o), c in sorted(branches.items()) if c == 0]
missed += [f"cover {name}" for name, c in sorted(covers.items()) if c == 0 and name not in bins]
Path(missed_path).write_text("".join(f"{m}\n" for m in missed))

def share(points):
    return sum(1 for c in points.values() if c), len(points)

line_hit, line_all = share(lines)
branch_hit, branch_all = share(branches)
counted = {k: c for k, c in covers.items() if k not in bins}
cover_hit, cover_all = share(counted)
line_share = 100.0 * line_hit / line_all
branch_share = 100.0 * branch_hit / max(branch_all, 1)
print(f"lines      {line_hit} of {line_all}, {line_share:.2f}% (target {target:.0f}%)")
print(f"branches   {branch_hit} of {branch_all}, {branch_share:.2f}% (target {target:.0f}%)")
print(f"covers     {cover_hit} of {cover_all} bins and RTL cover properties, {len(bins)} excluded (target all)")
for name, c in sorted(counted.items()):
    if c == 0:
        print(f"bin never hit: {name}")
print(f"misses in {missed_path}")
ok = line_share >= target and branch_share >= target and cover_hit == cover_all and cover_all > 0
sys.exit(0 if ok else 1)
EOF
