#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import slx_model as model  # noqa: E402

CORNERS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                       "corners.txt")
COLUMNS = "op ct w A B status g sign_a mag_a sign_b mag_b inv iterations power swap"


def read_table(path, columns=None):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                rows.append(tuple(int(field, 16) for field in fields[:columns]))
    return rows


def vector_line(opcode, ct, w, A, B, build_width):
    try:
        outcome = model.job(opcode, ct, A, B, w, build_width)
    except model.BoundExceeded as error:
        return None, f"# bound exceeded: {opcode:x} {ct:x} {w:x} {A:x} {B:x} ({error})"
    fields = (
        opcode, ct, w, A, B,
        int(outcome["status"]),
        outcome["g"],
        int(outcome["b_a"] < 0), abs(outcome["b_a"]),
        int(outcome["b_b"] < 0), abs(outcome["b_b"]),
        outcome["inv"],
        outcome["iterations"],
        outcome["power"],
        int(outcome["swap"]),
    )
    return " ".join(f"{field:x}" for field in fields), None


def header(name, build_width, description):
    return [
        f"# {name}: {description}",
        f"# W {build_width:x}",
        f"# {COLUMNS}",
        "# all fields hexadecimal; inv is the INV result field (g when not invertible)",
    ]


def write_set(folder, name, build_width, description, jobs):
    lines = header(name, build_width, description)
    failures = []
    for job in jobs:
        line, failure = vector_line(*job, build_width)
        if failure:
            failures.append(failure)
            lines.append(failure)
        else:
            lines.append(line)
    path = os.path.join(folder, f"{name}.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path, len(jobs), failures


# SETS
def exhaustive_block(first_a):
    lines = []
    for A in range(first_a, 256, 8):
        for B in range(256):
            for opcode in model.OPCODES:
                for ct in (0, 1):
                    lines.append(vector_line(opcode, ct, 8, A, B, 8))
    return lines


def write_exhaustive(folder):
    with multiprocessing.Pool(8) as pool:
        blocks = pool.map(exhaustive_block, range(8))
    lines = header("exhaustive_W8", 8, "every A and B at w = W = 8, both opcodes and modes")
    failures = []
    for block in blocks:
        for line, failure in block:
            lines.append(failure or line)
            if failure:
                failures.append(failure)
    path = os.path.join(folder, "exhaustive_W8.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path, len(lines) - 4, failures


def random_jobs(build_width, count, seed, min_width):
    rng = random.Random(f"{seed}-{build_width}")
    low = max(min_width, build_width // 2)
    jobs = []
    for _ in range(count):
        w = build_width if rng.random() < 0.75 else rng.randint(low, build_width)
        A = rng.getrandbits(w)
        B = rng.getrandbits(w)
        buffer_bits = 128 * ((w + 127) // 128)
        pick = rng.random()

        # common power, zero operand, bits above w
        if pick < 0.125:
            power = rng.randrange(w)
            A = (A >> power << power) | 1 << power
            B = (B >> power << power) | 1 << rng.randrange(power, w)
        elif pick < 0.1875:
            if rng.random() < 0.5:
                A = 0
            else:
                B = 0
        elif pick < 0.25 and buffer_bits > w:
            A |= 1 << rng.randrange(w, buffer_bits)
        jobs.append((rng.choice(model.OPCODES), rng.randint(0, 1), w, A, B))
    return jobs


def main():
    parser = argparse.ArgumentParser(description="Write job vector files from the reference model.")
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--widths", default="16,64,256,1024",
                        help="build widths of the random and corner sets")
    parser.add_argument("--sets", default="exhaustive,random,corners")
    parser.add_argument("--min-width", type=int, default=1,
                        help="leave out jobs narrower than this (64 for the top level)")
    parser.add_argument("--corners", default=CORNERS)
    arguments = parser.parse_args()

    os.makedirs(arguments.folder, exist_ok=True)
    widths = [int(width) for width in arguments.widths.split(",")]
    sets = arguments.sets.split(",")
    written = []

    if "exhaustive" in sets:
        written.append(write_exhaustive(arguments.folder))

    if "random" in sets:
        for width in widths:
            jobs = random_jobs(width, arguments.count, arguments.seed, arguments.min_width)
            written.append(write_set(arguments.folder, f"random_W{width}", width,
                                     f"seed {arguments.seed}, {arguments.count} jobs", jobs))

    if "corners" in sets:
        cases = read_table(arguments.corners)
        for width in sorted(set(widths) | {8}):
            jobs = [case for case in cases if arguments.min_width <= case[2] <= width]
            written.append(write_set(arguments.folder, f"corners_W{width}", width,
                                     "corner cases with w <= W", jobs))

    status = 0
    for path, count, failures in written:
        print(f"{path}: {count} jobs")
        for failure in failures:
            print(f"error: {failure}", file=sys.stderr)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
