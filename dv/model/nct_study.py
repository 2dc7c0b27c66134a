#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import slx_model as model  # noqa: E402

WORKERS = 8
SEARCH_WIDTHS = (16, 32, 64, 128, 256, 512, 1024)


def profile(a0, b0, w):
    return model.iteration_profile(a0, b0, w)


# EXHAUSTIVE
def exhaustive_slice(job):
    w, first = job
    worst, pair, peak = 0, None, 0
    for a0 in range(first, 1 << w, WORKERS):
        for b0 in range(1, 1 << w, 2):
            iterations, delta = profile(a0, b0, w)
            peak = max(peak, delta)
            if iterations > worst:
                worst, pair = iterations, (a0, b0)
    return worst, pair, peak


def exhaustive(pool, w):
    # staged pairs are exactly the pairs with b0 odd, so no other input needs a run
    parts = pool.map(exhaustive_slice, [(w, first) for first in range(1, WORKERS + 1)])
    worst, pair, _ = max(parts, key=lambda part: part[0])
    return worst, pair, max(part[2] for part in parts)


# ADVERSARIAL SEARCH
def fibonacci_pair(w, rng):
    small, large = 1, 1
    while (small + large).bit_length() <= w:
        small, large = large, small + large
    a0, b0 = large, small
    if rng.random() < 0.5:
        a0, b0 = b0, a0
    return a0, b0 | 1


def power_pair(w, rng):
    shape = rng.randrange(4)
    top = (1 << w) - 1
    if shape == 0:
        return top, (1 << (w - 1)) - 1
    if shape == 1:
        return (1 << (w - 1)) + 1, top
    if shape == 2:
        base = rng.choice((3, 5, 7))
        exponent = int(w / math.log2(base))
        return base ** exponent, base ** (exponent - 1)
    return top - 2, top


def tiled_pair(w, rng, seeds):
    a_tile, b_tile, tile_width = rng.choice(seeds)
    a0 = b0 = 0
    while a0.bit_length() + tile_width <= w:
        a0 = a0 << tile_width | a_tile
        b0 = b0 << tile_width | b_tile
    return max(a0, 1), b0 | 1


def start_pair(w, kind, rng, seeds):
    if kind == "fibonacci":
        return fibonacci_pair(w, rng)
    if kind == "power":
        return power_pair(w, rng)
    if kind == "tiled" and seeds:
        return tiled_pair(w, rng, seeds)
    return rng.getrandbits(w) | 1 << (w - 1), rng.getrandbits(w) | 1


def mutate(a0, b0, w, rng):
    choice = rng.randrange(6)
    position = rng.randrange(w) if rng.random() < 0.5 else rng.randrange(min(w, 12))
    if choice == 0:
        a0 ^= 1 << position
    elif choice == 1:
        b0 ^= 1 << max(position, 1)
    elif choice == 2:
        a0 += rng.choice((-1, 1)) << position
    elif choice == 3:
        b0 += rng.choice((-2, 2)) << max(position - 1, 0)
    elif choice == 4:
        a0, b0 = b0, a0
    else:
        a0 ^= 1 << position
        b0 ^= 1 << max(position, 1)
    mask = (1 << w) - 1
    a0 &= mask
    b0 = (b0 & mask) | 1
    return max(a0, 1), b0


def anneal(job):
    w, seed, kind, evaluations, seeds = job
    rng = random.Random(f"{seed}-{w}-{kind}")
    a0, b0 = start_pair(w, kind, rng, seeds)
    current, peak = profile(a0, b0, w)
    best = (current, a0, b0)
    for step in range(evaluations):
        temperature = 2.0 * (1.0 - step / evaluations) + 0.05
        next_a, next_b = mutate(a0, b0, w, rng)
        iterations, delta = profile(next_a, next_b, w)
        peak = max(peak, delta)
        if iterations >= current or rng.random() < math.exp((iterations - current) / temperature):
            a0, b0, current = next_a, next_b, iterations
            if current > best[0]:
                best = (current, a0, b0)
    return best, peak


def adversarial(pool, w, seed, evaluations, seeds):
    kinds = ("random", "random", "random", "fibonacci", "power", "power", "tiled", "tiled")
    jobs = [(w, seed + index, kind, evaluations, seeds) for index, kind in enumerate(kinds)]
    results = pool.map(anneal, jobs)
    best = max(result[0] for result in results)
    return best[0], (best[1], best[2]), max(result[1] for result in results)


# FAST-MODE MEAN
def mean_slice(job):
    w, seed, count = job
    rng = random.Random(f"mean-{seed}")
    total, peak = 0, 0
    for _ in range(count):
        a0 = rng.getrandbits(w) or 1
        b0 = rng.getrandbits(w) | 1
        iterations, delta = profile(a0, b0, w)
        total += iterations
        peak = max(peak, delta)
    return total, peak


def main():
    parser = argparse.ArgumentParser(description="Worst-case iteration count against N_ct(w).")
    parser.add_argument("--quick", action="store_true", help="short run for CI")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-exhaustive", type=int, default=None)
    parser.add_argument("--evaluations", type=int, default=None,
                        help="annealing steps per start and width")
    arguments = parser.parse_args()

    top = arguments.max_exhaustive or (8 if arguments.quick else 12)
    evaluations = arguments.evaluations or (600 if arguments.quick else 4000)
    rows = []
    seeds = []
    delta_peak = 0
    started = time.time()

    with multiprocessing.Pool(WORKERS) as pool:
        for w in range(2, top + 1):
            worst, pair, peak = exhaustive(pool, w)
            rows.append((w, "exhaustive", worst, pair))
            delta_peak = max(delta_peak, peak)
            if w >= 6:
                seeds.append((pair[0], pair[1], w))

        for w in SEARCH_WIDTHS:
            worst, pair, peak = adversarial(pool, w, arguments.seed, evaluations, seeds)
            rows.append((w, "search", worst, pair))
            delta_peak = max(delta_peak, peak)

        count = 1000
        parts = pool.map(mean_slice, [(1024, f"{arguments.seed}-{index}", count // WORKERS)
                                      for index in range(WORKERS)])
        mean = sum(part[0] for part in parts) / (count // WORKERS * WORKERS) / 1024
        random_peak = max(part[1] for part in parts)

    failures = 0
    print(f"{'w':>5} {'method':<10} {'worst T':>8} {'T/w':>6} {'N_ct':>6} {'margin':>6}  pair")
    for w, method, worst, pair in rows:
        bound = model.ct_iterations(w)
        margin = bound - worst
        flag = "  EXCEEDS N_ct" if margin < 0 else ""
        failures += margin < 0
        shown = f"({pair[0]:#x}, {pair[1]:#x})" if w <= 64 else f"({pair[0].bit_length()}-bit pair)"
        print(f"{w:>5} {method:<10} {worst:>8} {worst / w:>6.3f} {bound:>6} {margin:>6}  "
              f"{shown}{flag}")
    print(f"fast-mode mean T/w at w = 1024 over 1000 pairs with odd b0: {mean:.3f} (target 1.3)")
    print(f"largest |delta| before zero: {random_peak} over those pairs, {delta_peak} over all runs"
          f" (the start value bitlen(a0) - bitlen(b0) included)")
    print(f"time: {time.time() - started:.0f} s")
    if failures:
        print(f"FAIL: {failures} widths exceed N_ct(w)")
    return 1 if failures or mean > 1.3 else 0


if __name__ == "__main__":
    sys.exit(main())
