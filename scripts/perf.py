#!/usr/bin/env python3
import argparse
import glob
import os
import random
import re
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import gen_vectors  # noqa: E402
import slx_model as model  # noqa: E402

OP_XGCD = model.OP_XGCD
OP_INV = model.OP_INV
NAMES = model.OPCODE_NAMES
DONE = int(model.Status.ST_DONE)
NOT_INVERTIBLE = int(model.Status.ST_NOT_INVERTIBLE)

# TARGETS
FAST_WIDTH = 1024
FAST_PAIRS = 1000
FAST_ITERATIONS_PER_BIT = 1.3
PROCESSING_CYCLES = 160
CT_ITERATIONS_PER_BIT = 1.75
CT_SEEDED = {256: 256, 1024: 96}  # pairs per opcode at each seeded width
CT_REFERENCE = 4  # fast pairs per opcode and shard, to separate the update cycles
LOAD_CONTEXTS = 8
LOAD_JOBS = 16
LOAD_CORES = 2
LOAD_BUSY = 0.90

PERF_LINE = re.compile(r"SLX_PERF op (\d+) ct (\d+) w (\d+) op_status (\w+) status (\w+) rerun (\d+) "
                       r"iterations (\d+) take_to_done (\d+) last_word_to_write (-?\d+)")
LOAD_LINE = re.compile(r"SLX_PERF load core (\d+) busy (\d+) window (\d+) run_busy (\d+) run (\d+)")


# JOB SETS
def fast_pair(seed, w):
    rng = random.Random(f"perf-fast-{seed}")
    return rng.getrandbits(w), rng.getrandbits(w) | 1


def ct_pair(seed, w):
    rng = random.Random(f"perf-ct-{w}-{seed}")
    ones = (1 << w) - 1
    pick = rng.randrange(16)
    A = rng.getrandbits(w)
    B = rng.getrandbits(w)
    if pick == 0:
        A = 0
    elif pick == 1:
        B = 0
    elif pick == 2:
        A |= 1 << rng.randrange(w, w + 64)
    elif pick == 3:
        power = rng.randrange(w)
        A = (A >> power << power) | 1 << power
        B = (B >> power << power) | 1 << rng.randrange(power, w)
    elif pick == 4:
        A, B = rng.choice([(1, B | 1), (A | 1, A | 1), (ones, ones), (ones, ones - 2), (1, 1)])
    elif pick < 8:
        B &= ~1
    elif pick < 12:
        A |= 1 << (w - 1)
        B |= 1 << (w - 1) | 1
    return A, B


def jobs_for(part, width, first, count):
    jobs = []
    if part == "fast":
        for seed in range(first, first + count):
            A, B = fast_pair(seed, width)
            jobs += [(OP_XGCD, 0, width, A, B), (OP_INV, 0, width, A, B)]
        return jobs
    if width == 8:
        pairs = [(A, B) for A in range(first, first + count) for B in range(256)]
    else:
        pairs = [ct_pair(seed, width) for seed in range(first, first + count)]
    for opcode in model.OPCODES:
        jobs += [(opcode, 1, width, A, B) for A, B in pairs]
        for seed in range(first, first + CT_REFERENCE):
            A, B = fast_pair(seed, width)
            jobs.append((opcode, 0, width, A, B))
    return jobs


def write_vectors(arguments):
    lines = []
    for job in jobs_for(arguments.part, arguments.width, arguments.first, arguments.count):
        line, failure = gen_vectors.vector_line(*job, arguments.width)
        if failure:
            print(f"error: {failure}", file=sys.stderr)
            return 1
        lines.append(line)
    with open(arguments.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


def write_load_jobs(arguments):
    with open(arguments.out, "w") as handle:
        for seed in range(LOAD_CONTEXTS * LOAD_JOBS):
            A, B = fast_pair(100000 + seed, arguments.width)
            opcode = OP_XGCD if seed % 2 == 0 else OP_INV
            handle.write(f"{opcode:x} 0 {arguments.width:x} {A:x} {B:x}\n")
    return 0


# LOGS
class Runs:
    def __init__(self, folder, pattern):
        self.jobs = []
        self.problems = []
        logs = sorted(glob.glob(os.path.join(folder, pattern)))
        if not logs:
            self.problems.append(f"no logs {pattern} in {folder}")
        for log in logs:
            name = os.path.basename(log)
            vectors = log[:-len(".log")] + ".vec"
            expected = sum(1 for line in open(vectors) if line.strip()) if os.path.exists(vectors) else -1
            text = open(log, errors="replace").read()
            jobs = []
            for match in PERF_LINE.finditer(text):
                fields = [int(value, 16) if i in (3, 4) else int(value) for i, value in enumerate(match.groups())]
                jobs.append(dict(zip(("op", "ct", "w", "op_status", "status", "rerun", "iterations", "cycles",
                                      "window"), fields)))
            self.jobs += jobs
            summary = re.search(r"^(\d+) passed, (\d+) failed", text, re.M)
            if summary is None:
                self.problems.append(f"{name}: the run did not finish")
            elif int(summary.group(2)) != 0:
                self.problems.append(f"{name}: testbench reports {summary.group(2)} failed jobs")
            if len(jobs) != expected:
                self.problems.append(f"{name}: {len(jobs)} jobs measured, {expected} in the vectors")
            if any(job["rerun"] for job in jobs):
                self.problems.append(f"{name}: a job was rerun, so its cycles are not a clean figure")


# Every missed target fails the summary, as does a figure that cannot be measured.
MISSES = []


def verdict(met, figure):
    if not met:
        MISSES.append(figure)
    return "met" if met else "MISSED"


def summary_fast(folder):
    runs = Runs(folder, "fast_*.log")
    for opcode in model.OPCODES:
        jobs = [job for job in runs.jobs if job["op"] == opcode and job["ct"] == 0 and job["w"] == FAST_WIDTH
                and job["status"] in (DONE, NOT_INVERTIBLE)]
        if len(jobs) != FAST_PAIRS:
            runs.problems.append(f"fast {NAMES[opcode]}: {len(jobs)} jobs measured, {FAST_PAIRS} wanted")
            continue
        name = NAMES[opcode]
        iterations = sum(job["iterations"] for job in jobs) / len(jobs)
        processing = [job["cycles"] - job["iterations"] for job in jobs]
        mean_processing = sum(processing) / len(processing)
        bound = FAST_ITERATIONS_PER_BIT * FAST_WIDTH
        iterations_met = verdict(iterations <= bound, f"fast {name} mean iterations")
        processing_met = verdict(max(processing) <= PROCESSING_CYCLES, f"fast {name} pre+post cycles")
        print(f"fast {name:4} W={FAST_WIDTH} {len(jobs)} pairs: mean iterations {iterations:.1f} = "
              f"{iterations / FAST_WIDTH:.3f}*W (max {max(job['iterations'] for job in jobs)}), "
              f"target <= {FAST_ITERATIONS_PER_BIT}*W: {iterations_met}")
        print(f"fast {name:4} W={FAST_WIDTH} pre+post cycles per job (take to res_done minus T): "
              f"mean {mean_processing:.1f}, min {min(processing)}, max {max(processing)}, "
              f"target <= {PROCESSING_CYCLES} per job: {processing_met}")
    return runs.problems


def summary_ct(folder):
    problems = []
    for width in [8] + sorted(CT_SEEDED):
        runs = Runs(folder, f"ct_w{width}_*.log")
        problems += runs.problems
        for opcode in model.OPCODES:
            ct = [job for job in runs.jobs if job["op"] == opcode and job["ct"] == 1 and job["w"] == width]
            fast = [job for job in runs.jobs if job["op"] == opcode and job["ct"] == 0 and job["w"] == width
                    and job["status"] in (DONE, NOT_INVERTIBLE)]
            wanted = 65536 if width == 8 else CT_SEEDED[width]
            if len(ct) != wanted or not fast:
                problems.append(f"ct {NAMES[opcode]} w={width}: {len(ct)} of {wanted} constant-time jobs "
                                f"and {len(fast)} reference jobs measured")
                continue
            counts = sorted({job["cycles"] for job in ct})
            errors = sum(1 for job in ct if job["op_status"] != DONE)
            identical = verdict(len(counts) == 1, f"ct {NAMES[opcode]} w={width} cycle count")
            print(f"ct {NAMES[opcode]:4} w={width:<4} {len(ct)} jobs ({errors} operand errors): "
                  f"take-to-res_done cycles seen {counts}, identical: {identical}")

            # A fast job spends T + ZERO_LAG update cycles between its last operand
            # word and its first result word, so the rest of that span is fixed work.
            fixed = sorted({job["window"] - job["iterations"] - model.ZERO_LAG for job in fast})
            windows = sorted({job["window"] for job in ct})
            bound = CT_ITERATIONS_PER_BIT * width
            if len(fixed) != 1:
                problems.append(f"ct {NAMES[opcode]} w={width}: update cycles not separable, the fast "
                                f"reference jobs show fixed work of {fixed} cycles")
                continue
            updates = max(windows) - fixed[0]
            bound_met = verdict(updates <= bound, f"ct {NAMES[opcode]} w={width} update cycles")
            print(f"ct {NAMES[opcode]:4} w={width:<4} update cycles {updates} (last word to first result "
                  f"word {windows}, less {fixed[0]} fixed cycles from {len(fast)} fast jobs), "
                  f"target <= 1.75*w = {bound:g}: {bound_met}")
    return problems


def summary_load(folder):
    problems = []
    log = os.path.join(folder, "sustained.log")
    if not os.path.exists(log):
        return [f"no log {log}"]
    text = open(log, errors="replace").read()
    result = re.search(r"^TEST sustained (PASS|FAIL.*)$", text, re.M)
    if result is None:
        problems.append("sustained: the test did not finish")
    elif result.group(1) != "PASS":
        problems.append(f"sustained: {result.group(1)}")
    cores = LOAD_LINE.findall(text)
    if len(cores) != LOAD_CORES:
        problems.append(f"sustained: busy figures of {len(cores)} cores in the log, {LOAD_CORES} wanted")
    wanted = LOAD_CONTEXTS * LOAD_JOBS
    window = re.search(r"sustained: (\d+) jobs, dispatch window (\d+)\.\.(\d+)", text)
    if window is None:
        problems.append("sustained: no dispatch window in the log")
    elif int(window.group(1)) != wanted:
        problems.append(f"sustained: {window.group(1)} jobs run, {wanted} wanted")
    else:
        print(f"load W=1024 {LOAD_CORES} cores, {LOAD_CONTEXTS} contexts x {LOAD_JOBS} fast jobs, "
              f"memory latency 150..300, 20% stalls on every channel; window: first operand read to the last "
              f"job's first operand read (cycles {window.group(2)}..{window.group(3)})")
    for core, busy, span, run_busy, run in cores:
        fraction = int(busy) / int(span) if int(span) else 0.0
        busy_met = verdict(fraction >= LOAD_BUSY, f"load core {core} busy share")
        print(f"load core {core}: busy {busy} of {span} window cycles = {100 * fraction:.1f}% "
              f"(whole run {100 * int(run_busy) / max(int(run), 1):.1f}%), target >= {100 * LOAD_BUSY:.0f}%: "
              f"{busy_met}")
    return problems


def main():
    parser = argparse.ArgumentParser(description="Job sets and figures of the performance runs.")
    commands = parser.add_subparsers(dest="command", required=True)
    vectors = commands.add_parser("vectors", help="vector file of one shard")
    vectors.add_argument("part", choices=("fast", "ct"))
    vectors.add_argument("--width", type=int, required=True)
    vectors.add_argument("--first", type=int, required=True, help="first seed, or first A at w = 8")
    vectors.add_argument("--count", type=int, required=True)
    vectors.add_argument("--out", required=True)
    load = commands.add_parser("load-jobs", help="job file of the sustained top-level test")
    load.add_argument("--width", type=int, default=1024)
    load.add_argument("--out", required=True)
    summary = commands.add_parser("summary", help="figures of one part beside their targets")
    summary.add_argument("part", choices=("fast", "ct", "load"))
    summary.add_argument("folder")
    arguments = parser.parse_args()

    if arguments.command == "vectors":
        return write_vectors(arguments)
    if arguments.command == "load-jobs":
        return write_load_jobs(arguments)
    problems = {"fast": summary_fast, "ct": summary_ct, "load": summary_load}[arguments.part](arguments.folder)
    for problem in problems:
        print(f"NOT MEASURED: {problem}")
    for figure in MISSES:
        print(f"MISSED: {figure}")
    return 1 if problems or MISSES else 0


if __name__ == "__main__":
    sys.exit(main())
