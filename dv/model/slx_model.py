from dataclasses import dataclass
from enum import IntEnum
from typing import NamedTuple

# OPCODES AND LIMITS
OP_XGCD = 1
OP_INV = 2
OPCODES = (OP_XGCD, OP_INV)
ZERO_LAG = 2
OPCODE_NAMES = {OP_XGCD: "XGCD", OP_INV: "INV"}


class Status(IntEnum):
    ST_DONE = 0x00
    ST_NOT_INVERTIBLE = 0x01
    ST_ZERO_OPERAND = 0x02
    ST_RANGE_ERROR = 0x03
    ST_BAD_OPCODE = 0x10
    ST_BAD_WIDTH = 0x11
    ST_BAD_BUFFER = 0x12
    ST_RESERVED_SET = 0x13
    ST_DESC_ERROR = 0x20
    ST_READ_ERROR = 0x21
    ST_WRITE_ERROR = 0x22
    ST_ABORTED = 0x30
    ST_FAULT = 0x31
    ST_KEY_ERROR = 0x32


class BoundExceeded(Exception):
    pass


# SIZES
def clog2(value):
    return (value - 1).bit_length()


def delta_bits(build_width):
    return clog2(build_width) + 2


def ct_iterations(w):
    return w + ((3 * w) >> 2)


def field_bytes(w):
    return 16 * ((w + 2 + 127) // 128)


def result_bytes(w, opcode):
    return field_bytes(w) if opcode == OP_INV else 3 * field_bytes(w)


def trailing_zeros(value):
    return (value & -value).bit_length() - 1


def saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return max(low, min(high, value))


# STAGING
@dataclass(frozen=True)
class Staged:
    a0: int
    b0: int
    power: int
    swap: bool
    bitlen_a: int
    bitlen_b: int
    op_status: Status


def stage(opcode, A, B, w):
    if opcode not in OPCODES:
        raise ValueError(f"unknown opcode {opcode}")
    if A < 0 or B < 0 or w < 1:
        raise ValueError("operands are unsigned and w is at least 1")

    if (A >> w) or (B >> w):
        status = Status.ST_RANGE_ERROR
    elif A == 0 or B == 0:
        status = Status.ST_ZERO_OPERAND
    else:
        status = Status.ST_DONE

    # Operand errors stage the substitute pair that a constant-time job runs on.
    if status != Status.ST_DONE:
        return Staged(1, 1, 0, False, 1, 1, status)

    power = min(trailing_zeros(A), trailing_zeros(B))
    a0 = A >> power
    b0 = B >> power
    swap = b0 % 2 == 0
    if swap:
        a0, b0 = b0, a0
    return Staged(a0, b0, power, swap, a0.bit_length(), b0.bit_length(), status)


# REDUCTION STATE
class State(NamedTuple):
    a: int
    b: int
    u: int
    m: int
    y: int
    n: int
    delta: int


class Step(NamedTuple):
    case: str  # shift-a, shift-b, sum-a, diff-a, sum-b, diff-b, hold
    s: int  # shift amount, 2 for a sum or difference, 0 for a hold
    k: int
    delta_before: int
    numerator_v: int  # u or y side before the shift
    numerator_w: int  # m or n side before the shift
    after: State


@dataclass(frozen=True)
class Reduction:
    state: State
    iterations: int  # T
    updates: int  # T plus the lag updates applied
    cycles: int  # update cycles of the run, holds included
    trace: list


def start_state(a0, b0, build_width):
    delta = saturate(a0.bit_length() - b0.bit_length(), delta_bits(build_width))
    return State(a0, b0, 1, 0, 0, 1, delta)


def k_in_range(value, s):
    # K(1) = {0, 1}, K(2) = {-1..2}, K(3) = {-3..4}
    modulus = 1 << s
    residue = value % modulus
    return residue - modulus if residue > modulus // 2 else residue


def exact_shift(value, s):
    if value % (1 << s):
        raise ArithmeticError(f"{value} not divisible by 2**{s}")
    return value >> s


# UPDATE RULE
def update(state, a0, b0, bits):
    a, b, u, m, y, n, delta = (state.a, state.b, state.u, state.m, state.y,
                               state.n, state.delta)

    # shift of a
    if a % 2 == 0:
        s = 3 if a == 0 else min(trailing_zeros(a), 3)
        k = k_in_range(-u * b0, s)
        top, bottom = u + k * b0, m - k * a0
        after = State(exact_shift(a, s), b, exact_shift(top, s),
                      exact_shift(bottom, s), y, n, saturate(delta - s, bits))
        return Step("shift-a", s, k, delta, top, bottom, after)

    # shift of b
    if b % 2 == 0:
        s = 3 if b == 0 else min(trailing_zeros(b), 3)
        k = k_in_range(-y * b0, s)
        top, bottom = y + k * b0, n - k * a0
        after = State(a, exact_shift(b, s), u, m, exact_shift(top, s),
                      exact_shift(bottom, s), saturate(delta + s, bits))
        return Step("shift-b", s, k, delta, top, bottom, after)

    # sum or difference
    use_sum = (a + b) % 4 == 0
    if use_sum:
        k = k_in_range(-(u + y) * b0, 2)
        value, top, bottom = a + b, u + y + k * b0, m + n - k * a0
    else:
        k = k_in_range(-(u - y) * b0, 2)
        value, top, bottom = a - b, u - y + k * b0, m - n - k * a0
    value = exact_shift(value, 2)
    new_v = exact_shift(top, 2)
    new_w = exact_shift(bottom, 2)
    label = "sum" if use_sum else "diff"

    if delta >= 0:
        after = State(value, b, new_v, new_w, y, n, saturate(delta - 1, bits))
        return Step(label + "-a", 2, k, delta, top, bottom, after)

    # b - a is the negated a candidate
    if not use_sum:
        value, new_v, new_w = -value, -new_v, -new_w
    after = State(a, value, u, m, new_v, new_w, saturate(delta + 1, bits))
    return Step(label + "-b", 2, k, delta, top, bottom, after)


def hold(state):
    return Step("hold", 0, 0, state.delta, 0, 0, state)


# RUN
def reduce(a0, b0, build_width, ct=False, w=None, trace=False):
    if a0 < 1 or b0 < 1 or b0 % 2 == 0:
        raise ValueError("a0 must be positive and b0 positive and odd")
    if w is None:
        w = max(a0.bit_length(), b0.bit_length())
    if max(a0.bit_length(), b0.bit_length()) > w or w > build_width:
        raise ValueError("operands wider than w, or w wider than the build")

    bits = delta_bits(build_width)
    state = start_state(a0, b0, build_width)
    steps = [] if trace else None

    # The fast-mode watchdog is not modelled, so a hang shows as an exception.
    cycle_limit = ct_iterations(w) if ct else 4 * w + 16
    iterations = None
    updates = 0
    cycles = 0
    while not ct or cycles < cycle_limit:
        if iterations is not None and updates == iterations + ZERO_LAG:
            if not ct:
                break
            step = hold(state)
        elif iterations is None and cycles >= cycle_limit:
            break
        else:
            step = update(state, a0, b0, bits)
            updates += 1
        state = step.after
        cycles += 1
        if steps is not None:
            steps.append(step)
        if iterations is None and (state.a == 0 or state.b == 0):
            iterations = updates

    if iterations is None:
        mode = "constant-time" if ct else "fast"
        raise BoundExceeded(f"{mode} run of ({a0}, {b0}) at w={w} ended without zero")
    return Reduction(state, iterations, updates, cycles, steps)


def iteration_profile(a0, b0, build_width):
    """T and the largest |delta|, from a, b and delta alone, which are all that the case choice reads."""
    bits = delta_bits(build_width)
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    a, b = a0, b0
    delta = max(low, min(high, a0.bit_length() - b0.bit_length()))
    peak = abs(delta)
    count = 0
    while a and b:
        count += 1
        if not a & 1:
            s = min(trailing_zeros(a), 3)
            a >>= s
            delta = max(low, delta - s)
        elif not b & 1:
            s = min(trailing_zeros(b), 3)
            b >>= s
            delta = min(high, delta + s)
        else:
            if (a + b) & 3 == 0:
                value = a + b
            else:
                value = a - b if delta >= 0 else b - a
            if delta >= 0:
                a = value >> 2
                delta = max(low, delta - 1)
            else:
                b = value >> 2
                delta = min(high, delta + 1)
        peak = max(peak, abs(delta))
    return count, peak


# FINAL VALUES
def final_values(state):
    r = state.a + state.b
    cu = state.u + state.y
    cm = state.m + state.n
    if r < 0:
        cu, cm = -cu, -cm
    return abs(r), cu, cm


def to_field(value, w):
    return value.to_bytes(field_bytes(w), "little", signed=True)


def from_field(data):
    return int.from_bytes(data, "little", signed=True)


def canonical_inverse(c, modulus):
    for candidate in (c - 2 * modulus, c - modulus, c, c + modulus, c + 2 * modulus):
        if 0 <= candidate < modulus:
            return candidate
    raise ArithmeticError(f"coefficient {c} outside [-2M, 2M] for M={modulus}")


# JOB
def job(opcode, ct, A, B, w, build_width):
    staged = stage(opcode, A, B, w)
    outcome = {
        "opcode": opcode,
        "ct": bool(ct),
        "w": w,
        "A": A,
        "B": B,
        "staged": staged,
        "status": staged.op_status,
        "g": 0,
        "b_a": 0,
        "b_b": 0,
        "inv": 0,
        "iterations": 0,
        "cycles": 0,
        "power": staged.power,
        "swap": staged.swap,
        "result": b"",
        "reduction": None,
    }

    if staged.op_status != Status.ST_DONE and not ct:
        return outcome

    run = reduce(staged.a0, staged.b0, build_width, ct, w)
    outcome["reduction"] = run
    outcome["cycles"] = run.cycles

    if staged.op_status != Status.ST_DONE:
        outcome["result"] = bytes(result_bytes(w, opcode))
        return outcome

    outcome["iterations"] = run.iterations
    core_g, cu, cm = final_values(run.state)
    g = core_g << staged.power
    b_a, b_b = (cm, cu) if staged.swap else (cu, cm)
    outcome.update(g=g, b_a=b_a, b_b=b_b)

    if opcode == OP_XGCD:
        outcome["result"] = to_field(g, w) + to_field(b_a, w) + to_field(b_b, w)
        return outcome

    if g != 1:
        outcome["status"] = Status.ST_NOT_INVERTIBLE
        outcome["inv"] = g
    else:
        outcome["inv"] = canonical_inverse(b_a, B)
    outcome["result"] = to_field(outcome["inv"], w)
    return outcome


# DEBUG READOUT
class DebugRow(NamedTuple):
    count: int  # updates applied so far
    state: State


def debug_trace(opcode, A, B, w, build_width, ct=False):
    """Core state as the debug window shows it, before the first update cycle and after each one."""
    staged = stage(opcode, A, B, w)
    if staged.op_status != Status.ST_DONE:
        raise ValueError("operand errors are not traced")
    run = reduce(staged.a0, staged.b0, build_width, ct, w, trace=True)
    rows = [DebugRow(0, start_state(staged.a0, staged.b0, build_width))]
    rows += [DebugRow(count, step.after) for count, step in enumerate(run.trace, 1)]
    return staged, rows
