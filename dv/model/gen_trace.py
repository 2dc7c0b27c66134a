#!/usr/bin/env python3
"""Per-update reduction trace of the jobs in a core vector file, for the debug readout checks."""
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import slx_model as model  # noqa: E402


def words_of(build_width):
    # 32-bit words that the core testbench reads of each pair, a sign word included
    return (build_width + 5 + 31) // 32 + 1


def hex_of(value, bits):
    return f"{value % (1 << bits):0{bits // 4}x}"


def trace_lines(line_number, fields, build_width):
    opcode, ct, width, A, B = fields[:5]
    staged = model.stage(opcode, A, B, width)
    if staged.op_status != model.Status.ST_DONE and not ct:
        return []
    run = model.reduce(staged.a0, staged.b0, build_width, ct=bool(ct), w=width, trace=True)
    bits = 32 * words_of(build_width)
    states = [model.start_state(staged.a0, staged.b0, build_width)]
    states += [step.after for step in run.trace]
    lines = []
    for count, state in enumerate(states):
        values = (state.a, state.b, state.u, state.y, state.m, state.n)
        text = " ".join(hex_of(value, bits) for value in values)
        lines.append(f"{line_number} {count} {text} {hex_of(state.delta, 32)}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vectors", type=Path)
    parser.add_argument("out", type=Path)
    parser.add_argument("--width", type=int, required=True, help="build width W")
    parser.add_argument("--max", type=int, default=100, help="jobs traced from the top of the file")
    arguments = parser.parse_args()

    lines = []
    jobs = 0
    for line_number, text in enumerate(arguments.vectors.read_text().splitlines(), 1):
        fields = text.split()
        if len(fields) != 15 or text.startswith("#"):
            continue
        if jobs == arguments.max:
            break
        jobs += 1
        lines += trace_lines(line_number, [int(field, 16) for field in fields], arguments.width)
    arguments.out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
