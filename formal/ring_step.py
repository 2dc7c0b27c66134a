#!/usr/bin/env python3
import argparse
import os
import random
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import slx_model as model  # noqa: E402

PACKAGE = os.path.join(ROOT, "rtl", "core", "slx_core_pkg.sv")
STATE = ("a", "b", "u", "m", "y", "n")


# SYMBOLIC INTEGERS
# Just enough arithmetic to write a rule once and read it both as Python
# integers (checked against the model) and as SMT-LIB terms (given to z3).
class Term:

    def __init__(self, text):
        self.text = text

    @staticmethod
    def wrap(value):
        if isinstance(value, Term):
            return value
        return Term(str(value) if value >= 0 else f"(- {-value})")

    def __add__(self, other):
        return Term(f"(+ {self.text} {Term.wrap(other).text})")

    __radd__ = __add__

    def __sub__(self, other):
        return Term(f"(- {self.text} {Term.wrap(other).text})")

    def __rsub__(self, other):
        return Term(f"(- {Term.wrap(other).text} {self.text})")

    def __mul__(self, other):
        return Term(f"(* {self.text} {Term.wrap(other).text})")

    __rmul__ = __mul__

    def __neg__(self):
        return Term(f"(- {self.text})")


class Values:

    def __init__(self, **values):
        self.__dict__.update(values)


# RULE TABLE
# Each case of the update rule gives the numerators of the values it
# replaces. Every numerator of a row is divided exactly by 2**shift, and the
# values a case does not name are held.
def shift_a(v, k):
    return {"a": v.a, "u": v.u + k * v.b0, "m": v.m - k * v.a0}


def shift_b(v, k):
    return {"b": v.b, "y": v.y + k * v.b0, "n": v.n - k * v.a0}


def sum_a(v, k):
    return {"a": v.a + v.b, "u": v.u + v.y + k * v.b0, "m": v.m + v.n - k * v.a0}


def diff_a(v, k):
    return {"a": v.a - v.b, "u": v.u - v.y + k * v.b0, "m": v.m - v.n - k * v.a0}


def sum_b(v, k):
    return {"b": v.a + v.b, "y": v.u + v.y + k * v.b0, "n": v.m + v.n - k * v.a0}


def diff_b(v, k):
    return {"b": v.b - v.a, "y": -(v.u - v.y + k * v.b0), "n": -(v.m - v.n - k * v.a0)}


# case, side, shift, k range, Bezout line base in slx_core_pkg, numerators
CASES = (
    ("shift-a", "a", 1, range(0, 2), "BzShift1", shift_a),
    ("shift-a", "a", 2, range(-1, 3), "BzShift2", shift_a),
    ("shift-a", "a", 3, range(-3, 5), "BzShift3", shift_a),
    ("sum-a", "a", 2, range(-1, 3), "BzSum", sum_a),
    ("diff-a", "a", 2, range(-1, 3), "BzDiff", diff_a),
    ("shift-b", "b", 1, range(0, 2), "BzShift1", shift_b),
    ("shift-b", "b", 2, range(-1, 3), "BzShift2", shift_b),
    ("shift-b", "b", 3, range(-3, 5), "BzShift3", shift_b),
    ("sum-b", "b", 2, range(-1, 3), "BzSum", sum_b),
    ("diff-b", "b", 2, range(-1, 3), "BzDiff", diff_b),
)


class Row:

    def __init__(self, case, side, shift, k, base, line, numerators):
        self.case = case
        self.side = side
        self.shift = shift
        self.k = k
        self.base = base
        self.line = line  # offset within the case, as the package orders it
        self.numerators = numerators

    @property
    def name(self):
        k = f"k{self.k}" if self.k >= 0 else f"km{-self.k}"
        return f"{self.case.replace('-', '_')}_s{self.shift}_{k}"

    def after(self, v):
        values = self.numerators(v, self.k)
        return {name: values.get(name, getattr(v, name)) for name in STATE}, values


def rows():
    table = []
    for case, side, shift, ks, base, numerators in CASES:
        for line, k in enumerate(ks):
            table.append(Row(case, side, shift, k, base, line, numerators))
    return table


# CHECK AGAINST THE RTL ENCODING
# The op of a row is OpSideA or OpSideB plus its Bezout line, which is the
# case base plus the offset of k in its range.
def package_constants():
    with open(PACKAGE) as handle:
        text = handle.read()
    found = dict(re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", text))
    return {name: int(value) for name, value in found.items()}


def check_encoding(table):
    constants = package_constants()
    problems = []
    ops = {}
    for row in table:
        line = constants[row.base] + row.line
        op = constants["OpSideA" if row.side == "a" else "OpSideB"] + line
        if op in ops:
            problems.append(f"{row.name} and {ops[op]} share op {op}")
        ops[op] = row.name
    expected = set(range(constants["OpHold"] + 1, constants["OpInit"]))
    if set(ops) != expected:
        problems.append(f"rows cover ops {sorted(set(ops))}, the package has {sorted(expected)}")
    if constants["BzClear"] != constants["BzDiff"] + 4:
        problems.append("the package has Bezout lines after the differences")
    for base, count in (("BzShift1", 2), ("BzShift2", 4), ("BzShift3", 8), ("BzSum", 4)):
        following = {"BzShift1": "BzShift2", "BzShift2": "BzShift3", "BzShift3": "BzSum",
                     "BzSum": "BzDiff"}[base]
        if constants[following] - constants[base] != count:
            problems.append(f"{base} does not hold {count} lines")
    return problems


# CHECK AGAINST THE MODEL
# Every step of the model's traces must be the row of its case, shift and k,
# with exact divisions and the same next state.
def check_model(table, seed):
    index = {(row.case, row.shift, row.k): row for row in table}
    hit = set()
    problems = []
    steps = 0

    pairs = [(a0, b0, 6) for a0 in range(1, 64) for b0 in range(1, 64, 2)]
    generator = random.Random(seed)
    for _ in range(300):
        w = generator.choice((16, 64, 256))
        pairs.append((generator.randrange(1, 1 << w), generator.randrange(1, 1 << w) | 1, w))

    for a0, b0, w in pairs:
        for ct in (False, True):
            reduction = model.reduce(a0, b0, w, ct=ct, w=w, trace=True)
            state = model.start_state(a0, b0, w)
            if state[:6] != (a0, b0, 1, 0, 0, 1):
                problems.append(f"start state of ({a0}, {b0}) differs from INIT")
            for step in reduction.trace:
                steps += 1
                if step.case == "hold":
                    if step.after[:6] != state[:6]:
                        problems.append(f"hold of ({a0}, {b0}) changes the state")
                    state = step.after
                    continue
                row = index.get((step.case, step.s, step.k))
                if row is None:
                    problems.append(f"no row for {step.case} s={step.s} k={step.k}")
                    break
                hit.add(row.name)
                values = Values(a0=a0, b0=b0, **state._asdict())
                after, numerators = row.after(values)
                divisor = 1 << row.shift
                inexact = [name for name, value in numerators.items() if value % divisor]
                quotients = {name: value // divisor for name, value in numerators.items()}
                after.update(quotients)
                if inexact or tuple(after[name] for name in STATE) != step.after[:6]:
                    problems.append(f"{row.name} differs from the model at ({a0}, {b0})")
                    break
                state = step.after
            if len(problems) > 5:
                return problems, hit, steps
    missed = [row.name for row in table if row.name not in hit]
    if missed:
        problems.append("rows the model never took: " + " ".join(missed))
    return problems, hit, steps


# SMT-LIB QUERIES
# start: the start state of INIT meets the two identities.
# ring: the two identities before the step and the exact divisions of the
# row imply the two identities after it.
# exact: the identities and the exact division of the value and its b0-side
# numerator imply that the a0-side numerator divides exactly too. The
# quotient is given as a term, because z3 does not decide the same claim
# stated with mod. With b0 = 4*j + r the term uses b0*b0 = 8*e + 1, so the
# query is split on r = 1 and r = 3, and the odd query shows that these are
# the only residues of an odd b0.
def symbols():
    return Values(**{name: Term(name) for name in STATE + ("a0", "b0")})


def identities(v):
    return (f"(= (+ (* {v.u.text} a0) (* {v.m.text} b0)) {v.a.text})",
            f"(= (+ (* {v.y.text} a0) (* {v.n.text} b0)) {v.b.text})")


def header(names):
    lines = ["(set-logic QF_NIA)"]
    lines += [f"(declare-const {name} Int)" for name in names]
    return lines


def ring_query(row):
    v = symbols()
    values = row.numerators(v, row.k)
    divisor = 1 << row.shift
    post = {name: Term(f"{name}_next") for name in values}
    names = list(STATE) + ["a0", "b0"] + [f"{name}_next" for name in values]
    lines = header(names)
    lines += [f"(assert {fact})" for fact in identities(v)]
    lines += [f"(assert (= (* {divisor} {post[name].text}) {value.text}))"
              for name, value in values.items()]
    after = Values(a0=v.a0, b0=v.b0, **{name: post.get(name, getattr(v, name)) for name in STATE})
    lines.append(f"(assert (not (and {' '.join(identities(after))})))")
    lines.append("(check-sat)")
    return "\n".join(lines) + "\n"


def exact_query(row, residue):
    v = symbols()
    values = row.numerators(v, row.k)
    divisor = 1 << row.shift
    value, b0_side, a0_side = (values[name] for name in
                               (("a", "u", "m") if row.side == "a" else ("b", "y", "n")))
    j = Term("j")
    e = 2 * j * j + j if residue == 1 else 2 * j * j + 3 * j + 1
    quotient = (Term("value_next") - Term("b0_next") * v.a0) * v.b0 - (8 // divisor) * e * a0_side
    names = list(STATE) + ["a0", "b0", "j", "value_next", "b0_next"]
    lines = header(names)
    lines += [f"(assert {fact})" for fact in identities(v)]
    lines.append(f"(assert (= b0 (+ (* 4 j) {residue})))")
    lines.append(f"(assert (= (* {divisor} value_next) {value.text}))")
    lines.append(f"(assert (= (* {divisor} b0_next) {b0_side.text}))")
    lines.append(f"(assert (not (= {a0_side.text} (* {divisor} {quotient.text}))))")
    lines.append("(check-sat)")
    return "\n".join(lines) + "\n"


def start_query():
    start = Values(a=Term("a0"), b=Term("b0"), u=1, m=0, y=0, n=1)
    start = Values(**{name: Term.wrap(getattr(start, name)) for name in STATE})
    lines = header(["a0", "b0"])
    lines.append(f"(assert (not (and {' '.join(identities(start))})))")
    lines.append("(check-sat)")
    return "\n".join(lines) + "\n"


def odd_query():
    lines = header(["b0", "h"])
    lines.append("(assert (= b0 (+ (* 2 h) 1)))")
    lines.append("(assert (not (or (= (mod b0 4) 1) (= (mod b0 4) 3))))")
    lines.append("(check-sat)")
    return "\n".join(lines) + "\n"


def queries(table):
    yield "start", start_query()
    yield "odd", odd_query()
    for row in table:
        yield f"ring_{row.name}", ring_query(row)
        yield f"exact_{row.name}_r1", exact_query(row, 1)
        yield f"exact_{row.name}_r3", exact_query(row, 3)


def solve(path, timeout):
    # Only a plain "unsat" proves the row. sat, unknown, a time-out or any
    # other output fails it.
    try:
        result = subprocess.run(["z3", f"-T:{timeout}", path], capture_output=True, text=True,
                                timeout=timeout + 30)
    except (OSError, subprocess.TimeoutExpired) as error:
        return f"error: {error}"
    answer = result.stdout.strip()
    if result.returncode != 0:
        return f"rc={result.returncode} {answer} {result.stderr.strip()[:80]}"
    return answer


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "formal", "ring_step"))
    parser.add_argument("--timeout", type=int, default=120)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    table = rows()
    failed = 0

    problems = check_encoding(table)
    print(f"{'encoding':34} {'FAIL' if problems else 'PASS'}  {len(table)} rows against "
          f"{os.path.relpath(PACKAGE, ROOT)}")
    for problem in problems:
        print("  " + problem)
    failed += bool(problems)

    start = time.time()
    problems, hit, steps = check_model(table, arguments.seed)
    print(f"{'model':34} {'FAIL' if problems else 'PASS'}  {steps} steps, {len(hit)} rows taken, "
          f"{time.time() - start:.0f} s")
    for problem in problems[:10]:
        print("  " + problem)
    failed += bool(problems)

    os.makedirs(arguments.out, exist_ok=True)
    for name, query in queries(table):
        path = os.path.join(arguments.out, f"{name}.smt2")
        with open(path, "w") as handle:
            handle.write(query)
        start = time.time()
        answer = solve(path, arguments.timeout)
        verdict = "PASS" if answer == "unsat" else "FAIL"
        failed += verdict == "FAIL"
        print(f"{name:34} {verdict}  {answer}, {time.time() - start:.1f} s", flush=True)

    print(f"{'ring_step':34} {'FAIL' if failed else 'PASS'}  {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
