#!/usr/bin/env python3
import argparse
import collections
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import slx_model as model  # noqa: E402

TARGET = 0.99

# Registers named by the design review next to the uniform draw: the zero
# flags and their copies, the iteration counter copies and delta.
NAMED = (
    "seq.zero1_q", "seq.zero2_q", "seq.count1_q", "seq.count2_q", "seq.iter1_q",
    "seq.iter2_q", "ctl.delta_q", "ctl.zero_seen_q", "red.zero_q",
)

# Bits of the job token (slx_job_t, 356 bits, context at the top)
TOKEN_CTX_BIT = 353
TOKEN_SEQ_BIT = 320
TOKEN_SECRET_BIT = 314
TOKEN_TAG_BIT = 210
ROUTE_CTX_BIT = 24  # slx_route_t, 27 bits, context at the top

# Directed points that show the upsets land. Each has its register, bit,
# anchor, offset, result hold and the classes it may end in. A result anchor
# counts back from the transfer cycle, so offset 0 upsets the token in the
# cycle that slx_cpl takes it.
SANITY = (
    # a0 before PRE ends: a fault or a correct result
    ("red.a0_q", 0, "load", 1, 0, {"masked", "reported"}),
    ("red.a0_q", 1, "load", 2, 0, {"masked", "reported"}),
    ("red.a0_q", 5, "load", 3, 0, {"masked", "reported"}),
    ("red.a0_q", 0, "load", 6, 0, {"masked", "reported"}),
    # parity of a early in the reduction must be caught
    ("red.ab_sum_q", 0, "iter", 4, 0, {"reported"}),
    # the job parity covers the result token
    ("seq.result_q.job", TOKEN_TAG_BIT, "slot", 2, 0, {"reported"}),
    # the token check of slx_cpl, in the transfer cycle after a hold
    ("seq.result_q.job", TOKEN_CTX_BIT, "result", 0, 3, {"reported"}),
    ("seq.result_q.job", TOKEN_SEQ_BIT, "result", 0, 2, {"reported"}),
    ("seq.result_q.job", TOKEN_SECRET_BIT, "result", 0, 1, {"reported"}),
    ("seq.result_q.job", TOKEN_TAG_BIT, "result", 0, 4, {"reported"}),
    ("seq.result_q.job", TOKEN_CTX_BIT, "result", 0, 0, {"reported"}),
    ("seq.result_q.job_parity", 0, "result", 0, 2, {"reported"}),
    # while the result is held, before the transfer cycle
    ("seq.result_q.job", TOKEN_SEQ_BIT, "result", 2, 3, {"reported"}),
    # the route alone is read only after a failed check
    ("seq.result_q.route", ROUTE_CTX_BIT, "result", 0, 2, {"masked"}),
)

# One point in four holds its result back for one to four cycles.
HOLD_SHARE = 4
HOLD_MAX = 4

MISS_CLASSES = ("silent", "misreported", "misrouted", "hang")


# POINTS
def draw_job(rng, build_width):
    while True:
        opcode = rng.choice(model.OPCODES)
        ct = rng.randint(0, 1)
        w = build_width if rng.random() < 0.75 else rng.randint(max(64, build_width // 2),
                                                                  build_width)
        A = rng.getrandbits(w)
        B = rng.getrandbits(w)
        if rng.random() < 0.125:
            power = rng.randrange(w // 2)
            A = (A >> power << power) | 1 << power
            B = (B >> power << power) | 1 << rng.randrange(power, w)
        if A == 0 or B == 0:
            continue
        try:
            outcome = model.job(opcode, ct, A, B, w, build_width)
        except model.BoundExceeded:
            continue
        return opcode, ct, w, A, B, outcome


def point_line(number, set_name, register, select, cycle_draw, anchor, offset, position, hold,
               job, tag):
    opcode, ct, w, A, B, outcome = job
    staged = outcome["staged"]
    fields = [
        opcode, ct, w, A, B, staged.power, int(staged.swap), staged.bitlen_a, staged.bitlen_b,
        staged.a0, staged.b0, int(outcome["status"]), outcome["g"],
        int(outcome["b_a"] < 0), abs(outcome["b_a"]), int(outcome["b_b"] < 0),
        abs(outcome["b_b"]), outcome["inv"], outcome["iterations"], tag,
    ]
    head = (f"{number:x} {set_name} {register} {select:x} {cycle_draw:x} {anchor} {offset:x} "
            f"{position:x} {hold:x}")
    return head + " " + " ".join(f"{field:x}" for field in fields)


def draw(arguments):
    width = arguments.width
    lines = []

    rng = random.Random(f"sanity-{arguments.seed}-{width}")
    job = draw_job(rng, width)
    while job[0] != model.OP_XGCD or job[1] != 0 or job[5]["staged"].power != 0:
        job = draw_job(rng, width)
    for number, (register, position, anchor, offset, hold, _) in enumerate(SANITY):
        lines.append(point_line(number, "sanity", register, 0, 0, anchor, offset, position, hold,
                                job, rng.getrandbits(64)))

    base = len(SANITY)
    named_total = arguments.named * len(NAMED)
    for index in range(arguments.count + named_total):
        number = base + index
        rng = random.Random(f"point-{arguments.seed}-{width}-{number}")
        job = draw_job(rng, width)
        if index < arguments.count:
            set_name, register = "uniform", "-"
        else:
            set_name, register = "named", NAMED[(index - arguments.count) % len(NAMED)]
        # The hold has its own generator, so it changes no job or upset draw.
        holds = random.Random(f"hold-{arguments.seed}-{width}-{number}")
        hold = holds.randint(1, HOLD_MAX) if holds.randrange(HOLD_SHARE) == 0 else 0
        lines.append(point_line(number, set_name, register, rng.getrandbits(64),
                                rng.getrandbits(32), "-", 0, 0, hold, job, rng.getrandbits(64)))

    os.makedirs(arguments.out, exist_ok=True)
    shards = [[] for _ in range(arguments.shards)]
    for number, line in enumerate(lines):
        shards[number % arguments.shards].append(line)
    for shard, shard_lines in enumerate(shards):
        with open(os.path.join(arguments.out, f"points_{shard}.txt"), "w") as handle:
            handle.write("\n".join(shard_lines) + "\n")
    print(f"{len(lines)} points ({len(SANITY)} sanity, {arguments.count} uniform, "
          f"{named_total} named) in {arguments.shards} shards")
    return 0


# REPORT
def figure(counts):
    changed = counts["reported"] + sum(counts[name] for name in MISS_CLASSES)
    return changed, (counts["reported"] / changed if changed else 1.0)


def report(arguments):
    points = []
    jobs = {}
    clean = []
    ended = 0
    problems = []
    logs = sorted(os.path.join(arguments.out, name) for name in os.listdir(arguments.out)
                  if name.startswith("log_"))
    if not logs:
        problems.append("no shard logs")
    for path in logs:
        with open(path) as handle:
            for text in handle:
                fields = text.split()
                if not fields:
                    continue
                if fields[0] == "POINT":
                    points.append({
                        "id": int(fields[1]), "set": fields[2], "register": fields[3],
                        "bit": int(fields[4]), "cycle": int(fields[5]), "length": int(fields[6]),
                        "state": fields[7], "class": fields[8], "detail": fields[9].rstrip(","),
                        "job": " ".join(fields[10:]),
                    })
                elif fields[0] == "JOB":
                    jobs[int(fields[1])] = (fields[2], fields[3])
                elif fields[0] == "CLEAN":
                    clean.append(text.strip())
                elif fields[0] == "END":
                    ended += 1
    if ended != len(logs):
        problems.append(f"{len(logs) - ended} shard(s) did not finish")
    expected = len(SANITY) + arguments.count + arguments.named * len(NAMED)
    if len(points) + len(clean) != expected:
        problems.append(f"{len(points) + len(clean)} of {expected} points ran")

    # sanity points
    for point in points:
        if point["set"] != "sanity":
            continue
        allowed = SANITY[point["id"]][5]
        verdict = "ok" if point["class"] in allowed else "FAILED"
        print(f"sanity {point['register']} bit {point['bit']} cycle {point['cycle']} "
              f"({point['state']}): {point['class']} {point['detail']}, {verdict}")
        if point["class"] not in allowed:
            problems.append(f"sanity point {point['id']} ended {point['class']}, expected one of "
                            f"{sorted(allowed)}")

    # figures
    print()
    print(f"Upset campaign at W = {arguments.width}, seed {arguments.seed}")
    sets = collections.OrderedDict((("uniform", None), ("named", None)))
    for set_name in sets:
        counts = collections.Counter(point["class"] for point in points if point["set"] == set_name)
        sets[set_name] = counts
        changed, share = figure(counts)
        print(f"{set_name:8s} {sum(counts.values()):5d} points: masked {counts['masked']}, "
              f"reported {counts['reported']}, silent {counts['silent']}, "
              f"misreported {counts['misreported']}, misrouted {counts['misrouted']}, "
              f"hang {counts['hang']}; "
              f"{100 * share:.2f}% of {changed} result-changing upsets reported")

    # upsets of the offered result, the transfer cycle included
    offered = [point for point in points if point["state"] == "SQ_RESULT"]
    for label, chosen in (("while offered", offered),
                          ("in the transfer cycle", [point for point in offered
                                                     if "transfer-cycle" in point["detail"]])):
        counts = collections.Counter(point["class"] for point in chosen)
        token = collections.Counter(point["class"] for point in chosen
                                    if point["register"].startswith("seq.result_q.job"))
        print(f"upsets {label}: {len(chosen)} points ("
              + ", ".join(f"{name} {number}" for name, number in sorted(counts.items()))
              + f"), on the job token or its parity: {sum(token.values())} ("
              + ", ".join(f"{name} {number}" for name, number in sorted(token.items())) + ")")

    # by register group, uniform draw
    groups = collections.OrderedDict()
    for point in points:
        if point["set"] != "uniform":
            continue
        name = point["register"]
        group = name if name.startswith("seq.") else name.split(".")[0]
        groups.setdefault(group, collections.Counter())[point["class"]] += 1
    print()
    print(f"{'register or unit':28s} {'points':>6s} {'masked':>6s} {'reported':>8s} {'missed':>6s}")
    for group, counts in sorted(groups.items()):
        missed = sum(counts[name] for name in MISS_CLASSES)
        print(f"{group:28s} {sum(counts.values()):6d} {counts['masked']:6d} "
              f"{counts['reported']:8d} {missed:6d}")

    # misses
    misses = [point for point in points
              if point["class"] in MISS_CLASSES and point["set"] != "sanity"]
    by_register = collections.OrderedDict()
    for point in sorted(misses, key=lambda point: (point["register"], point["id"])):
        by_register.setdefault(point["register"], []).append(point)
    print()
    print(f"Misses ({len(misses)}), by register:")
    listing = []
    for register, group in by_register.items():
        print(f"  {register}: {len(group)}")
        for point in group:
            line = (f"    bit {point['bit']} cycle {point['cycle']} of {point['length']} "
                    f"({point['state']}), point {point['id']} {point['set']}, {point['job']}: "
                    f"{point['class']} {point['detail']}")
            print(line)
            A, B = jobs.get(point["id"], ("?", "?"))
            listing.append(f"{line.strip()} A={A} B={B} register={register}")
    for text in clean:
        print(f"clean run differs from the model: {text}")
        problems.append("clean runs differ from the model")
    with open(os.path.join(arguments.out, "misses.txt"), "w") as handle:
        handle.write("\n".join(listing) + ("\n" if listing else ""))

    # what the uniform misses changed
    kinds = collections.Counter()
    for point in misses:
        if point["set"] != "uniform":
            continue
        parts = set(point["detail"].split(","))
        if point["class"] == "hang":
            kinds["hang"] += 1
        elif parts & {"fields", "write_data"} or any(part.startswith("status") for part in parts):
            kinds["result value or status"] += 1
        elif any(part.startswith("token") for part in parts):
            kinds["job token only"] += 1
        else:
            kinds["iteration count only"] += 1
    print()
    print("Uniform misses by what changed: " +
          (", ".join(f"{kind} {number}" for kind, number in sorted(kinds.items())) or "none"))
    value_misses = kinds["result value or status"] + kinds["hang"]
    reported = sets["uniform"]["reported"]
    print(f"Counting only result values, status and hangs: {reported} reported, {value_misses} "
          f"missed ({100 * reported / max(1, reported + value_misses):.2f}%)")

    # verdict
    uniform_changed, uniform_share = figure(sets["uniform"])
    met = uniform_changed > 0 and uniform_share >= TARGET
    if uniform_changed == 0:
        problems.append("no uniform point changed a result")
    print()
    words = (f"faults W={arguments.width}: {100 * uniform_share:.2f}% of {uniform_changed} "
             f"result-changing upsets reported over {arguments.count} uniform points, "
             f"target {100 * TARGET:.0f}%")
    print(("MET " if met else "MISSED " if uniform_changed else "NOT MEASURED ") + words)
    for problem in problems:
        print(f"error: {problem}")
    return 0 if met and not problems else 1


def main():
    parser = argparse.ArgumentParser(description="Upset campaign points and report.")
    parser.add_argument("command", choices=("draw", "report"))
    parser.add_argument("--width", type=int, default=64)
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--named", type=int, default=25, help="points per named register")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--shards", type=int, default=8)
    parser.add_argument("--out", required=True, help="folder of the point files and shard logs")
    arguments = parser.parse_args()
    return draw(arguments) if arguments.command == "draw" else report(arguments)


if __name__ == "__main__":
    sys.exit(main())
