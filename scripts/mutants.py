#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "waiver", "proof"]

# UNITS BY ROLE
CONTROL = ["slx_ctl", "slx_seq", "slx_ring", "slx_regs", "slx_dma", "slx_cpl", "slx_dbg", "slx_key"]
DATAPATH = ["slx_red", "slx_cpa", "slx_chk", "slx_stage"]
PER_ROLE = 15

# CHECK THAT MUST KILL A MUTANT OF EACH UNIT
# Units without a testbench of their own fall to a top-level test.
TESTS = {
    "slx_ctl": "unit_red_loop",
    "slx_red": "unit_red_loop",
    "slx_seq": "top_random_jobs_c1_w64",
    "slx_cpa": "top_random_jobs_c1_w64",
    "slx_chk": "top_random_jobs_c1_w64",
    "slx_ring": "unit_ring",
    "slx_regs": "top_regs_c1_w64",
    "slx_dma": "unit_dma",
    "slx_cpl": "unit_cpl",
    "slx_stage": "unit_stage",
    "slx_dbg": "core_random_W64_halt",
    "slx_key": "unit_key",
}

# FAULT OPERATORS, tried in this order, first match wins
OPERATORS = [
    ("eq", r"==(?!=)", "!="),
    ("ne", r"!=(?!=)", "=="),
    ("land", r"&&", "||"),
    ("lor", r"\|\|", "&&"),
    ("inc", r"(\+\s*)(1'b1|1)(?![\d'.])", r"\g<1>2"),
    ("true", r"1'b1", "1'b0"),
    ("false", r"1'b0", "1'b1"),
    ("ones", r"'1\b", "'0"),
    ("zeros", r"'0\b", "'1"),
    ("lt", r"(?<![<])<(?![<=])", ">="),
    ("gt", r"(?<![-=>])>(?![>=])", "<="),
    ("ge", r"(?<![>])>=", "<"),
    ("plus", r"(?<=[\w)\]\s])\+(?![+:=])", "-"),
    ("minus", r"(?<=[\w)\]\s])-(?![-:>=])", "+"),
    ("band", r"(?<![&])&(?![&=])", "|"),
    ("bor", r"(?<![|])\|(?![|=>-])", "&"),
    ("xor", r"(?<![~])\^(?![~])", "|"),
    ("not", r"~(?=[\w(])", ""),
    ("lnot", r"!(?=[\w(])", ""),
    ("shl", r"(?<!<)<<(?!<)", ">>"),
    ("shr", r"(?<!>)>>(?!>)", "<<"),
    ("if", r"(?<=\bif \()(.*)\)(?=\s*(begin)?\s*$)", r"!(\1))"),
    ("index", r"\[(\w+)\]", r"[\1 + 1]"),
]

SKIP_WORDS = (
    "module endmodule package endpackage input output inout parameter localparam logic wire reg "
    "bit int integer genvar typedef import function endfunction task endtask struct enum union "
    "always always_ff always_comb always_latch initial case unique priority casez default begin end "
    "endcase else generate endgenerate for assert assume cover return automatic"
).split()
ASSERT_GUARDS = ("FORMAL", "SYNTHESIS", "SLX_NO_ASSERT", "VERILATOR")


def unit_of(path):
    for unit in sorted(CONTROL + DATAPATH, key=len, reverse=True):
        if path.stem == unit or path.stem.startswith(unit + "_"):
            return unit
    return None


def logic_lines(path):
    """Line number and text of every line of logic that an operator applies to."""
    guard = []
    in_block = False
    continued = False
    in_typedef = False
    depth = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw
        if in_block:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_block = False
        text = re.sub(r"/\*.*?\*/", "", text)
        if "/*" in text:
            text, in_block = text.split("/*", 1)[0], True
        code = text.split("//", 1)[0].strip()
        was_continued, continued = continued, code.endswith("\\")
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                guard.append(name in ASSERT_GUARDS)
            elif kind == "endif" and guard:
                guard.pop()
            continue
        if in_typedef or code.startswith("typedef"):
            in_typedef = "}" not in code and (in_typedef or "{" in code)
            continue
        if depth > 0 or re.match(r"(`|(\w+\s*:\s*)?(assert|assume|cover|property)\b)", code):
            depth = max(depth, 0) + code.count("(") - code.count(")")
            continue
        if not code or was_continued or continued or any(guard) or "\t" in raw:
            continue
        core = re.sub(r"^(end\s+)?(else\s+)?", "", code)
        core = re.sub(r"^[\w',\s]+:(?!:)\s*", "", core)
        first = re.match(r"[\w`$.#)]+", core)
        if not first or first.group(0) in SKIP_WORDS or core[0] in "`.#)$":
            continue
        if re.match(r"(assign\s+)?unused\w*\s*=", core):
            continue
        if re.match(r"if\s*\(\s*!\s*rst_n\w*\s*\)", core) or re.search(r":\s*gen_\w*$", core):
            continue
        if re.search(r"\$(error|display|fatal|info|warning|finish|stop)\b", core):
            continue
        if first.group(0) != "assign" and re.match(r"\w+(::\w+)?\s+(#|\w+\s*[(;,\[]|\[)", core):
            continue
        if fault(code):
            yield number, raw


def fault(code):
    """First operator that applies to one line of code, as (name, new code)."""
    split = re.search(r"(?<![<>=!])(<=|=)(?!=)", code)
    right = split.end() if split else 0
    depth, inside = 0, []
    for char in code:
        depth += char == "["
        inside.append(depth > 0)
        depth -= char == "]"
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if name == "index" and match.start() < right:
                continue
            if name in ("plus", "minus") and inside[match.start()]:
                continue
            if name == "index" and match.group(1).isdigit():
                new = f"[{int(match.group(1)) ^ 1}]"
            else:
                new = match.expand(replacement)
            return name, code[:match.start()] + new + code[match.end():]
    return None


def candidates(units):
    rows = []
    for folder in ("core", "top"):
        for path in sorted((ROOT / "rtl" / folder).glob("*.sv")):
            if unit_of(path) in units:
                rows += [f"{path.relative_to(ROOT)}:{n}" for n, _ in logic_lines(path)]
    return rows


def shuf(lines, count, seed, role):
    source = WORK / f"random_{seed}_{role}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(hashlib.shake_256(f"slx-mutants-{seed}-{role}".encode()).digest(1 << 16))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]
    for row in rows:
        for column in COLUMNS:
            row.setdefault(column, "")
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    body = ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(body) + "\n")


def changed_lines(base):
    """file:line of every RTL line added or changed since the commit base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", "rtl"], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout
    lines = set()
    file = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and file:
            start, _, count = re.search(r"\+(\d+)(,(\d+))?", text).groups()
            for n in range(int(start), int(start) + int(count or 1)):
                lines.add(f"{file}:{n}")
    return lines


def draw(args):
    rows = read_table()
    if rows and not args.add:
        sys.exit(f"{TABLE.relative_to(ROOT)} exists; later draws only add rows (use --add)")
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    tests = TESTS | dict(item.split("=", 1) for item in args.test)
    drawn = []
    for role, units in (("control", CONTROL), ("datapath", DATAPATH)):
        if args.units:
            units = [unit for unit in units if unit in args.units]
            if not units:
                continue
        pool = [line for line in candidates(units) if line not in taken]
        if args.changed_since:
            changed = changed_lines(args.changed_since)
            pool = [line for line in pool if line in changed]
        picked = shuf(pool, args.per_role, args.seed, role)
        if len(picked) < args.per_role:
            print(f"warning: only {len(picked)} {role} lines to draw from")
        drawn += picked
    for place in drawn:
        file, line = place.rsplit(":", 1)
        raw = (ROOT / file).read_text().splitlines()[int(line) - 1]
        code = raw.split("//", 1)[0].strip()
        name, new = fault(code)
        unit = unit_of(Path(file))
        rows.append(
            {
                "id": f"m{max([int(r['id'][1:]) for r in rows] + [0]) + 1:02d}",
                "unit": unit,
                "file": file,
                "line": line,
                "old": code,
                "new": new,
                "test": tests[unit],
                "waiver": "",
                "proof": "",
            }
        )
        print(f"{rows[-1]['id']}  {place}  {name}: {code}  ->  {new}")
    write_table(rows)
    print(f"{len(drawn)} rows added to {TABLE.relative_to(ROOT)}")


# RUN
def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    ignore = shutil.ignore_patterns(".git", "__pycache__", "obj_dir")
    shutil.copytree(ROOT, dest, ignore=lambda d, names: (["build"] if d == str(ROOT) else []) + list(ignore(d, names)))


def test_command(tree, test):
    """Shell command of one check, from make's dry run, the core runs or the top-level test list."""
    dry = subprocess.run(["make", "-n", "test"], cwd=tree, capture_output=True, text=True)
    for line in dry.stdout.splitlines():
        match = re.search(r"run_check\.sh\s+" + re.escape(test) + r"\s+(.*)$", line)
        if match:
            return match.group(1)
    if re.fullmatch(r"core_\w+_W\d+_\w+", test):
        return f"scripts/core_tests.sh {test} && grep -qx 'PASS {test}' build/results.txt"
    top = re.fullmatch(r"top_(\w+)_c(\d+)_w(\d+)", test)
    if top and (tree / "dv" / "top" / "tests.list").exists():
        name, cores, width = top.groups()
        # The copy keeps only this test, and its recorded result decides.
        (tree / "dv" / "top" / "tests.list").write_text(f"{name} W={width}\n")
        return f"scripts/top_tests.sh {cores} && grep -qx 'PASS {test}' build/results.txt"
    return None


def module_check(tree, file):
    """Verilator elaboration of the mutated file's module within the whole design."""
    top = re.search(r"^\s*module\s+(\w+)", (tree / file).read_text(), re.M)
    if not top:
        return False, f"no module in {file}"
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-f", "rtl/top.f", "--top-module", top.group(1)]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    return result.returncode == 0, result.stderr[-2000:]


def object_folder(test):
    """Verilator output folder of the testbench that a check builds."""
    unit = re.fullmatch(r"unit_(\w+)", test)
    if unit:
        return Path("build") / f"unit_{unit.group(1)}"
    core = re.fullmatch(r"core_\w+_W(\d+)_\w+", test)
    if core:
        return Path("build") / "coretb" / f"w{core.group(1)}"
    top = re.fullmatch(r"top_\w+_c(\d+)_w(\d+)", test)
    if top:
        return Path("build") / "top" / f"c{top.group(1)}_w{top.group(2)}"
    return None


def seed(tree, test):
    """Copies the unmutated build of the check's testbench, times kept, into the copy."""
    folder = object_folder(test)
    if folder and (ROOT / folder).is_dir():
        shutil.copytree(ROOT / folder, tree / folder, symlinks=True, dirs_exist_ok=True)


def command_line(path):
    """Verilator command line recorded in an output folder's file list."""
    lines = path.read_text(errors="replace").splitlines() if path.exists() else []
    return next((line for line in lines if line.startswith("C ")), None)


def seeded_make(arguments):
    """Make for Verilator's build step in a seeded copy.

    Verilator rewrites every output file, so each file whose text matches the
    unmutated build gets that build's time back first, and make then compiles
    only what the mutant changed. Nothing is restored when the Verilator
    command lines differ.
    """
    base = os.environ.get("SLX_SEED_ROOT")
    if base and "-C" in arguments:
        folder = Path(arguments[arguments.index("-C") + 1])
        reference = Path(base) / folder
        stamps = list(folder.glob("*__verFiles.dat"))
        if len(stamps) == 1 and command_line(stamps[0]) == command_line(reference / stamps[0].name):
            for new in folder.iterdir():
                old = reference / new.name
                if new.is_file() and old.is_file() and new.read_bytes() == old.read_bytes():
                    times = old.stat()
                    os.utime(new, ns=(times.st_atime_ns, times.st_mtime_ns))
    os.execvp("make", ["make"] + arguments)


def run_test(tree, test, timeout, jobs):
    command = test_command(tree, test)
    if command is None:
        return "no-test", f"no check {test} in make test"
    seed(tree, test)
    # The same JOBS as make test gives the same Verilator command line.
    environment = dict(os.environ, SLX_SEED_ROOT=str(ROOT), JOBS=str(jobs))
    # A seed built with coverage is only reused by a build with coverage.
    folder = object_folder(test)
    stamps = list((tree / folder).glob("*__verFiles.dat")) if folder else []
    if stamps and "--coverage-line" in (command_line(stamps[0]) or ""):
        environment["COVERAGE"] = "1"
    environment["MAKE"] = " ".join(shlex.quote(part) for part in (sys.executable, str(Path(__file__).resolve()), "make"))
    log = tree / "build" / "mutant.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    try:
        with open(log, "w") as out:
            result = subprocess.run(["bash", "-c", command], cwd=tree, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout, env=environment)
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill, only the testbench's own watchdog is.
        return "timeout", f"no result after {timeout} s"
    text = log.read_text(errors="replace")
    results = tree / "build" / "results.txt"
    built = not results.exists() or not re.search(r"^FAIL (core_)?build_", results.read_text(), re.M)
    if not built or ("Exiting due to" in text and "%Error" in text and "Assertion" not in text):
        return "no-build", "build error in the test"
    return ("survived", "") if result.returncode == 0 else ("killed", f"exit {result.returncode}")


def run_row(row, timeout, jobs):
    tree = WORK / row["id"]
    copy_tree(tree)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return "line-gone", f"{row['file']}:{row['line']} no longer holds the old text"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    builds, message = module_check(tree, row["file"])
    if not builds:
        return "no-build", message.strip().splitlines()[0] if message.strip() else ""
    return run_test(tree, row["test"], timeout, jobs)


def recorded(run_id):
    """Results of the checks that this make invocation has already run on the unmutated tree."""
    stamp = ROOT / "build" / "results.run"
    results = ROOT / "build" / "results.txt"
    if not run_id or not stamp.exists() or stamp.read_text().strip() != run_id or not results.exists():
        return {}
    found = {}
    for line in results.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("PASS", "FAIL"):
            found.setdefault(words[1], set()).add(words[0])
    return found


def baseline(test, timeout, jobs, found):
    if test in found:
        if found[test] == {"PASS"}:
            return "survived", "passed earlier in this run"
        return "killed", "failed earlier in this run"
    tree = WORK / f"base_{test}"
    copy_tree(tree)
    return run_test(tree, test, timeout, jobs)


def proved(row, found):
    """Result of the row's equivalence proof, from this run or run now."""
    check = f"mutant_proof_{row['id']}"
    if check in found:
        return found[check] == {"PASS"}
    result = subprocess.run(["scripts/mutant_proofs.sh", row["id"]], cwd=ROOT, capture_output=True, text=True)
    return result.returncode == 0


def cost(row):
    """Rough build and run time of a row's check, longest first."""
    return {"top": 0, "core": 1}.get(row["test"].split("_", 1)[0], 2)


def run(args):
    rows = read_table()
    if not rows:
        sys.exit(f"no table at {TABLE.relative_to(ROOT)}")
    if args.select:
        rows = [r for r in rows if r["id"] in args.select or r["unit"] in args.select]
    results = {}
    found = recorded(args.run_id)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        bases = {t: pool.submit(baseline, t, args.timeout, args.jobs, found) for t in sorted({r["test"] for r in rows})}
        bases = {t: f.result() for t, f in bases.items()}
        for test, (state, note) in sorted(bases.items()):
            print(f"baseline {test}: {state} {note}".rstrip())
        jobs = {}
        for row in sorted(rows, key=cost):
            state, note = bases[row["test"]]
            if state != "survived":
                results[row["id"]] = ("no-test", f"unmutated {row['test']} does not pass: {state} {note}")
            else:
                jobs[row["id"]] = pool.submit(run_row, row, args.timeout, args.jobs)
        for key, future in jobs.items():
            results[key] = future.result()
    killed = failed = 0
    print(f"{'id':4} {'unit':9} {'place':26} {'test':22} result")
    for row in rows:
        state, note = results[row["id"]]
        # A survivor passes only on a proof that passes now or a waiver with its reason.
        proof = state == "survived" and bool(row["proof"]) and proved(row, found)
        if state == "killed" or proof or (state == "survived" and row["waiver"]):
            killed += 1
        else:
            failed += 1
        if proof:
            note = f"proved equivalent: {row['proof']}"
        elif state == "survived" and row["proof"]:
            note = f"equivalence proof fails (mutant_proof_{row['id']})"
        elif state == "survived" and row["waiver"]:
            note = f"waived: {row['waiver']}"
        place = f"{Path(row['file']).name}:{row['line']}"
        print(f"{row['id']:4} {row['unit']:9} {place:26} {row['test']:22} {state} {note}")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


# RELOCATE
def relocate(args):
    """Moves each row to the nearest line that still holds its old text."""
    rows = read_table()
    for row in rows:
        path = ROOT / row["file"]
        if not path.exists():
            print(f"{row['id']}: {row['file']} is gone")
            continue
        lines = path.read_text().splitlines()
        places = [n + 1 for n, text in enumerate(lines) if row["old"] in text]
        if not places:
            print(f"{row['id']}: old text is gone from {row['file']}")
            continue
        line = min(places, key=lambda n: abs(n - int(row["line"])))
        if line != int(row["line"]):
            print(f"{row['id']}: {row['file']} line {row['line']} -> {line}")
            row["line"] = str(line)
    write_table(rows)
    return 0


def main():
    if sys.argv[1:2] == ["make"]:
        seeded_make(sys.argv[2:])
    parser = argparse.ArgumentParser(description="One-line RTL mutants, drawn once and run against their tests.")
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="draw lines and write the table")
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("--per-role", type=int, default=PER_ROLE)
    p_draw.add_argument("--add", action="store_true", help="append to an existing table")
    p_draw.add_argument("--units", nargs="+", default=[], metavar="UNIT",
                        help="draw only from these units (still split by role)")
    p_draw.add_argument("--test", action="append", default=[], metavar="UNIT=CHECK",
                        help="check for a unit instead of the one in TESTS")
    p_draw.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only from lines added or changed since this commit")
    sub.add_parser("relocate", help="move rows to the lines that now hold their old text")
    p_run = sub.add_parser("run", help="apply each mutant to a copy and run its test")
    p_run.add_argument("select", nargs="*", help="row ids or unit names, all rows if none")
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--timeout", type=int, default=900, help="seconds per test")
    p_run.add_argument("--run-id", default="", help="make invocation whose recorded results stand as baselines")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "relocate":
        return relocate(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
