#!/usr/bin/env python3
import argparse
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import gen_vectors  # noqa: E402
import slx_model as model  # noqa: E402
from gen_vectors import COLUMNS  # noqa: E402
from slx_model import OP_INV, OP_XGCD, Status  # noqa: E402


# OPERANDS
def buffer_bits(w):
    return 128 * ((w + 127) // 128)


def random_operand(rng, w):
    bits = rng.randint(1, w) if rng.random() < 0.3 else w
    return rng.getrandbits(bits) | 1 << (bits - 1)


def random_pair(rng, w, even_b=False):
    A = random_operand(rng, w)
    B = random_operand(rng, w)
    if even_b:
        B = (B & ~1) or 2
    if rng.random() < 0.15:
        power = rng.randrange(w)
        A = (A >> power << power) | 1 << power
        B = (B >> power << power) | 1 << rng.randrange(power, w)
    return A, B


def random_width(rng, build_width):
    if build_width == 64 or rng.random() < 0.6:
        return build_width
    return rng.randint(64, build_width)


def random_jobs(rng, build_width, count, ct=None, opcode=None, vary_width=True):
    jobs = []
    for _ in range(count):
        w = random_width(rng, build_width) if vary_width else build_width
        A, B = random_pair(rng, w, even_b=rng.random() < 0.3)
        mode = rng.randint(0, 1) if ct is None else ct
        jobs.append((opcode or rng.choice(model.OPCODES), mode, w, A, B))
    return jobs


# JOB SETS, in the order the testbench consumes them
def set_smoke(rng, W):
    return [(OP_XGCD, 0, W, 0x1234567, 0x89ABCDF), (OP_INV, 0, W, 3, 0x10001),
            (OP_XGCD, 1, W, 12, 18), (OP_INV, 1, W, 0x10001, (1 << W) - 59)]


def set_directed(rng, W):
    jobs = []
    for w in sorted({64, W}):
        top = 1 << (w - 1)
        ones = (1 << w) - 1
        odd = rng.getrandbits(w) | 1
        for ct in (0, 1):
            jobs += [
                (OP_XGCD, ct, w, odd, odd),
                (OP_XGCD, ct, w, 1, odd),
                (OP_XGCD, ct, w, odd, 1),
                (OP_XGCD, ct, w, ones, ones),
                (OP_XGCD, ct, w, ones, ones - 1),
                (OP_XGCD, ct, w, top, top),
                (OP_XGCD, ct, w, top, 3 << (w - 3)),
                (OP_XGCD, ct, w, 1, 1),
                (OP_INV, ct, w, 1, odd),
                (OP_INV, ct, w, odd, 1),
                (OP_INV, ct, w, ones - 1, ones),
                (OP_INV, ct, w, top + 1, top),
            ]
    return jobs


def set_bad_operands(rng, W):
    jobs = []
    for w in sorted({64, W, 100 if W >= 128 else 64}):
        pad = buffer_bits(w)
        above = 1 << rng.randrange(w, pad) if pad > w else None
        A, B = random_pair(rng, w)
        for opcode in model.OPCODES:
            for ct in (0, 1):
                jobs += [
                    (opcode, ct, w, 0, B),
                    (opcode, ct, w, A, 0),
                    (opcode, ct, w, 0, 0),
                    (opcode, ct, w, A << 1 & ((1 << w) - 1) or 2, 6),
                ]
                if above:
                    jobs += [
                        (opcode, ct, w, A | above, B),
                        (opcode, ct, w, A, B | 1 << w),
                        (opcode, ct, w, above, 0),
                    ]
    return jobs


def set_finding2(rng, W):
    modulus = (rng.getrandbits(W) | 1 << (W - 1)) & ~1
    jobs = []
    for ct in (0, 1):
        jobs += [(OP_XGCD, ct, W, 3, 4), (OP_XGCD, ct, W, 3, 8), (OP_INV, ct, W, 3, 8),
                 (OP_INV, ct, W, 0x10001, modulus)]
    for _ in range(12):
        w = random_width(rng, W)
        A, B = random_pair(rng, w, even_b=True)
        jobs.append((rng.choice(model.OPCODES), rng.randint(0, 1), w, A | 1, B))
    return jobs


def set_finding4(rng, W):
    A, B = random_pair(rng, W)
    return [(OP_XGCD, 1, W, A, B)] + random_jobs(rng, W, 8, ct=0)


def ct_corner_jobs(rng, w, pad, degenerate=True):
    ones = (1 << w) - 1
    A, B = random_pair(rng, w)
    odd = rng.getrandbits(w) | 1 << (w - 1) | 1
    common = random_operand(rng, w // 2) | 1
    cases = [(A | 1, odd)]
    if degenerate:
        cases += [(odd, odd), (1, 1)]
    cases += [(ones, ones - 2), (0, B)]
    if degenerate:
        cases.append((A, 0))
    cases += [
        (0, 0),
        (common * 3 % (1 << w), common * 5 % (1 << w)),
        (A << 1 & ones or 2, B << 3 & ones or 8),
    ]
    if pad > w:
        cases.append((A | 1 << (pad - 1), B))
    return [(opcode, 1, w, x, y) for opcode in model.OPCODES for x, y in cases]


def set_ct_compare(rng, W):
    jobs = []
    for w in sorted({64, W}):
        jobs += ct_corner_jobs(rng, w, buffer_bits(w))
    return jobs


def set_abort(rng, W):
    return random_jobs(rng, W, 12, ct=1, opcode=OP_XGCD) + random_jobs(rng, W, 8)


# Fast jobs of small operands at declared width w, which finish in few updates.
def short_jobs(rng, w, count):
    jobs = []
    for _ in range(count):
        B = rng.getrandbits(16) | 1
        A = rng.getrandbits(16) or 3
        jobs.append((rng.choice(model.OPCODES), 0, w, A, B))
    return jobs


def set_abort_blocked(rng, W):
    long_jobs = [(OP_XGCD, 1, W) + random_pair(rng, W) for _ in range(6)]
    return long_jobs + short_jobs(rng, W, 12)


# Fast XGCD jobs at declared width W whose operands have up to 128 bits, for
# secret jobs with a full stream of key words and a short run.
def secret_jobs(rng, W, count):
    bits = min(W, 128)
    return [(OP_XGCD, 0, W, rng.getrandbits(bits) | 1 << (bits - 1), rng.getrandbits(bits) | 1 << (bits - 1))
            for _ in range(count)]


def set_abort_key(rng, W):
    return secret_jobs(rng, W, 8) + short_jobs(rng, W, 6)


def set_abort_halted(rng, W):
    return secret_jobs(rng, W, 6) + short_jobs(rng, W, 12)


def set_abort_error(rng, W):
    long_jobs = [(OP_XGCD, 1, W) + random_pair(rng, W) for _ in range(28)]
    return long_jobs + short_jobs(rng, W, 8)


def set_abort_flood(rng, W):
    return [(OP_XGCD, 1, W) + random_pair(rng, W)] + short_jobs(rng, W, 320)


# Fast XGCD jobs at declared width 64, which keep their reads short and their runs brief.
def fast_xgcd(rng, count):
    return [(OP_XGCD, 0, 64) + random_pair(rng, 64) for _ in range(count)]


# Per round a public XGCD at w = 256 for one context and a secret XGCD at
# w = 64 for the other, then a public, a secret and a public job that run.
def set_abort_cross_reads(rng, W):
    w = min(256, W)
    jobs = []
    for _ in range(2):
        jobs += [(OP_XGCD, 0, w) + random_pair(rng, w), (OP_XGCD, 0, 64) + random_pair(rng, 64)]
    return jobs + [(OP_XGCD, 0, w) + random_pair(rng, w), (OP_XGCD, 0, 64) + random_pair(rng, 64),
                   (OP_XGCD, 0, w) + random_pair(rng, w)]


# SECRET JOB SETS, each followed by the plain jobs the key tests run beside them
PLAIN_JOBS = 8


def jobs_at(rng, W, count, ct=None, opcode=None):
    return random_jobs(rng, W, count, ct, opcode, vary_width=False)


def with_plain(rng, W, jobs):
    return jobs + random_jobs(rng, W, PLAIN_JOBS, ct=0)


def set_key_basic(rng, W):
    jobs = []
    for w in sorted({W} | ({200} if W >= 256 else set())):
        pad = 64 * ((w + 63) // 64)
        for ct in (0, 1):
            A, B = random_pair(rng, w)
            k = random_operand(rng, w - 2)
            n = random_operand(rng, w - 2) | 1
            jobs += [
                (OP_XGCD, ct, w, A, B),
                (OP_INV, ct, w, A, B | 1),
                (OP_INV, ct, w, 0, n),
                (OP_INV, ct, w, 3 * k, 3 * n),
                (OP_XGCD, ct, w, random_operand(rng, w - 3) << 2, random_operand(rng, w - 1) << 1),
                (OP_XGCD, ct, w, A, 0),
            ]
            if pad > w:
                jobs += [(OP_XGCD, ct, w, A | 1 << rng.randrange(w, pad), B),
                         (OP_INV, ct, w, A, B | 1 << (pad - 1))]
    return with_plain(rng, W, jobs)


def set_key_ct(rng, W):
    jobs = []
    for w in sorted({W} | ({200} if W >= 256 else set())):
        jobs += ct_corner_jobs(rng, w, 64 * ((w + 63) // 64), degenerate=False)
    return with_plain(rng, W, jobs)


def set_key_result_id(rng, W):
    first, second = jobs_at(rng, W, 2, ct=0)
    return with_plain(rng, W, [first, first, second, second])


def set_zeroize(rng, W):
    pad = 64 * ((W + 63) // 64)
    A, B = random_pair(rng, W)
    k = random_operand(rng, W - 2)
    n = random_operand(rng, W - 2) | 1
    jobs = [
        (OP_XGCD, 0, W, A, B),
        (OP_INV, 1, W, random_operand(rng, W), random_operand(rng, W) | 1),
        (OP_XGCD, 0, W, random_operand(rng, W - 3) << 2, random_operand(rng, W - 1) << 1),
        (OP_XGCD, 1, W, A, 0),
        (OP_INV, 0, W, 3 * k, 3 * n),
        (OP_XGCD, 1, W, A | 1 << (pad - 1), B),
        (OP_XGCD, 1, W, B, A),
        (OP_XGCD, 1, W, A, B | 1),
        (OP_XGCD, 1, W, random_operand(rng, W), random_operand(rng, W) | 1),
    ]
    return jobs + random_jobs(rng, W, 2 * len(jobs), ct=0, vary_width=False)


# Fast jobs at full width, random with odd b0 and then the corners, for each opcode.
def set_pp_budget(rng, W):
    ones = (1 << W) - 1
    jobs = []
    for opcode in model.OPCODES:
        for _ in range(20):
            A = rng.getrandbits(W) | 1 << (W - 1)
            B = rng.getrandbits(W) | 1 << (W - 1) | 1
            jobs.append((opcode, 0, W, A, B))
        odd = rng.getrandbits(W) | 1 << (W - 1) | 1
        jobs += [(opcode, 0, W, 1, odd), (opcode, 0, W, odd, odd), (opcode, 0, W, ones, ones)]
    return jobs


SETS = {
    "smoke": set_smoke,
    "directed": set_directed,
    "bad_operands": set_bad_operands,
    "finding2": set_finding2,
    "finding4": set_finding4,
    "ct_compare": set_ct_compare,
    "abort": set_abort,
    "random_jobs": lambda rng, W: random_jobs(rng, W, 48),
    "key_basic": set_key_basic,
    "key_ct": set_key_ct,
    "zeroize": set_zeroize,
    "pp_budget": set_pp_budget,
    "key_result_id": set_key_result_id,
    "key_framing": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 12)),
    "key_dropped": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 6, ct=0)),
    "key_timeout": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 8, ct=0)),
    "key_abort": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 12, ct=1, opcode=OP_XGCD)),
    "key_reset_sweep": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 6, ct=1, opcode=OP_XGCD)),
    "key_slverr": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 4, ct=1, opcode=OP_XGCD)),
    "key_debug": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 6, ct=0)),
    "key_stale": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 100, ct=0)),
    "key_halt_race": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 160, ct=0)),
    "key_withdraw": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 4, ct=0)),
    "key_timeout_edge": lambda rng, W: with_plain(rng, W, jobs_at(rng, W, 24, ct=0)),
    "irq_race": lambda rng, W: random_jobs(rng, W, 80, ct=0),
    "irq_timeout": lambda rng, W: short_jobs(rng, W, 24),
    "irq_timeout_edit": lambda rng, W: short_jobs(rng, W, 48),
    "irq_count": lambda rng, W: short_jobs(rng, W, 96),
    "irq_wrap": lambda rng, W: short_jobs(rng, W, 16),
    "abort_blocked": set_abort_blocked,
    "abort_key": set_abort_key,
    "abort_halted": set_abort_halted,
    "abort_flood": set_abort_flood,
    "abort_error": set_abort_error,
    "abort_cross_reads": set_abort_cross_reads,
    "weights": lambda rng, W: short_jobs(rng, 64, 240),
    "key_stale_wait": lambda rng, W: secret_jobs(rng, W, 130) + short_jobs(rng, W, 30),
    "key_stale_held": lambda rng, W: secret_jobs(rng, W, 130) + short_jobs(rng, W, 30),
    "key_halt_cycle": lambda rng, W: secret_jobs(rng, W, 70),
    "key_abort_held": lambda rng, W: secret_jobs(rng, W, 16) + short_jobs(rng, W, 30),
    "key_stale_reuse": lambda rng, W: secret_jobs(rng, W, 160),
    "result_slots": lambda rng, W: secret_jobs(rng, W, 12) + short_jobs(rng, W, 40),
    "key_out_stuck": lambda rng, W: secret_jobs(rng, W, 40) + short_jobs(rng, W, 60),
    "key_out_stuck_mid": lambda rng, W: secret_jobs(rng, W, 40) + short_jobs(rng, W, 60),
    "key_out_abort": lambda rng, W: secret_jobs(rng, W, 40) + short_jobs(rng, W, 60),
    "key_out_edge": lambda rng, W: (secret_jobs(rng, W, 40) + jobs_at(rng, W, 16, ct=0, opcode=OP_INV) +
                                    [(OP_XGCD, 0, W, 0, rng.getrandbits(W) | 1) for _ in range(16)] +
                                    [(OP_XGCD, 1, W, 0, rng.getrandbits(W) | 1) for _ in range(36)]),
    "read_error_drain": lambda rng, W: fast_xgcd(rng, 10) + random_jobs(rng, W, 4, ct=0),
    "abort_reads": lambda rng, W: fast_xgcd(rng, 32) + random_jobs(rng, W, 4, ct=0),
    "doorbell_disabled": lambda rng, W: random_jobs(rng, W, 6),
    "doorbell_aborting": lambda rng, W: fast_xgcd(rng, 8) + random_jobs(rng, W, 4, ct=0),
    "cq_two_bad": lambda rng, W: random_jobs(rng, W, 48),
    "halted_abort": lambda rng, W: random_jobs(rng, W, 12, ct=0),
    "key_out_ct": lambda rng, W: (jobs_at(rng, W, 8, ct=1, opcode=OP_XGCD) + jobs_at(rng, W, 8, ct=1, opcode=OP_INV) +
                                  secret_jobs(rng, W, 24)),
}


def default_set(rng, W):
    return random_jobs(rng, W, 64)


def read_jobs(path):
    return gen_vectors.read_table(path, columns=5)


# INDEPENDENT CHECKS
def check(outcome, opcode, ct, w, A, B):
    status = outcome["status"]
    if (A >> w) or (B >> w):
        expected = Status.ST_RANGE_ERROR
    elif A == 0 or B == 0:
        expected = Status.ST_ZERO_OPERAND
    elif opcode == OP_INV and math.gcd(A, B) != 1:
        expected = Status.ST_NOT_INVERTIBLE
    else:
        expected = Status.ST_DONE
    if status != expected:
        return f"status {status.name}, expected {expected.name}"
    if expected in (Status.ST_RANGE_ERROR, Status.ST_ZERO_OPERAND):
        size = model.result_bytes(w, opcode) if ct else 0
        return None if outcome["result"] == bytes(size) else "result not zero"

    g = math.gcd(A, B)
    if outcome["g"] != g:
        return f"g {outcome['g']:x}, expected {g:x}"
    if outcome["b_a"] * A + outcome["b_b"] * B != g:
        return "b_a*A + b_b*B != g"
    if opcode == OP_INV:
        inverse = pow(A, -1, B) if g == 1 else g
        if outcome["inv"] != inverse:
            return f"inverse {outcome['inv']:x}, expected {inverse:x}"
        return None if model.from_field(outcome["result"]) == inverse else "field not inverse"
    fields = [model.from_field(outcome["result"][i * model.field_bytes(w):
                                                  (i + 1) * model.field_bytes(w)])
              for i in range(3)]
    return None if fields == [g, outcome["b_a"], outcome["b_b"]] else "fields differ"


def main():
    parser = argparse.ArgumentParser(description="Expected vectors of a top-level test.")
    parser.add_argument("--test", required=True)
    parser.add_argument("--width", type=int, default=64, help="build width W")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", help="job file (op ct w A B, hexadecimal) instead of the set")
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    rng = random.Random(f"{arguments.test}-{arguments.width}-{arguments.seed}")
    if arguments.jobs:
        # widths outside 64..W are descriptor errors, which the testbench predicts itself
        jobs = [job for job in read_jobs(arguments.jobs) if 64 <= job[2] <= arguments.width]
    else:
        jobs = SETS.get(arguments.test, default_set)(rng, arguments.width)

    lines = [f"# {arguments.test} W {arguments.width} seed {arguments.seed}", f"# {COLUMNS}"]
    failures = 0
    for opcode, ct, w, A, B in jobs:
        try:
            outcome = model.job(opcode, ct, A, B, w, arguments.width)
        except model.BoundExceeded as error:
            print(f"error: {opcode:x} {ct:x} {w:x} {A:x} {B:x}: {error}", file=sys.stderr)
            failures += 1
            continue
        problem = check(outcome, opcode, ct, w, A, B)
        if problem:
            print(f"error: {opcode:x} {ct:x} {w:x} {A:x} {B:x}: {problem}", file=sys.stderr)
            failures += 1
        fields = (opcode, ct, w, A, B, int(outcome["status"]), outcome["g"],
                  int(outcome["b_a"] < 0), abs(outcome["b_a"]),
                  int(outcome["b_b"] < 0), abs(outcome["b_b"]),
                  outcome["inv"], outcome["iterations"], outcome["power"], int(outcome["swap"]))
        lines.append(" ".join(f"{field:x}" for field in fields))

    with open(arguments.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
