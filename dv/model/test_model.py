import math
import multiprocessing
import os
import random
import sys
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import debug_trace  # noqa: E402
import slx_model as model  # noqa: E402
from gen_vectors import CORNERS, read_table  # noqa: E402
from slx_model import OP_INV, OP_XGCD, Status  # noqa: E402


# INDEPENDENT CHECKS
def check_trace(a0, b0, w, reduction, all_candidates=True):
    """Invariants, bounds and exact division after every update, in exact integers."""
    problems = []
    previous = model.start_state(a0, b0, w)
    for index, step in enumerate(reduction.trace):
        state = step.after
        where = f"({a0}, {b0}) update {index + 1} {step.case}"
        if state.u * a0 + state.m * b0 != state.a:
            problems.append(f"{where}: u*a0 + m*b0 != a")
        if state.y * a0 + state.n * b0 != state.b:
            problems.append(f"{where}: y*a0 + n*b0 != b")
        if max(abs(state.u), abs(state.y)) > b0 or max(abs(state.m), abs(state.n)) > a0:
            problems.append(f"{where}: Bezout value out of bounds {state}")
        if max(abs(state.a), abs(state.b)) > 1 << w:
            problems.append(f"{where}: a or b out of bounds {state}")
        if abs(step.numerator_v) > 5 * b0 or abs(step.numerator_w) > 5 * a0:
            problems.append(f"{where}: selected candidate beyond 5*b0 or 5*a0")

        # every k the datapath forms, not only the selected one
        if all_candidates and step.case.startswith("shift"):
            v, x = (previous.u, previous.m) if step.case == "shift-a" else (previous.y, previous.n)
            half = 1 << (step.s - 1)
            for k in range(-half + 1 if step.s > 1 else 0, half + 1):
                if abs(v + k * b0) > 5 * b0 or abs(x - k * a0) > 5 * a0:
                    problems.append(f"{where}: candidate k={k} beyond 5*b0 or 5*a0")
        elif all_candidates and step.case != "hold":
            for k in (-1, 0, 1, 2):
                for v, x in ((previous.u + previous.y, previous.m + previous.n),
                             (previous.u - previous.y, previous.m - previous.n)):
                    if abs(v + k * b0) > 5 * b0 or abs(x - k * a0) > 5 * a0:
                        problems.append(f"{where}: sum candidate k={k} beyond bounds")
        previous = state

    zero_at = next((i + 1 for i, step in enumerate(reduction.trace)
                    if step.after.a == 0 or step.after.b == 0), None)
    if zero_at != reduction.iterations:
        problems.append(f"({a0}, {b0}): first zero at {zero_at}, T = {reduction.iterations}")
    final = reduction.state
    if final.a != 0 and final.b != 0:
        problems.append(f"({a0}, {b0}): run ended without a zero")
    if abs(final.a + final.b) != math.gcd(a0, b0):
        problems.append(f"({a0}, {b0}): |a + b| is not gcd")
    return problems


def check_job(outcome, opcode, ct, A, B, w):
    """Expected job outcome from math.gcd, pow and the Bezout identity."""
    problems = []
    where = f"{model.OPCODE_NAMES[opcode]} ct={ct} w={w} A={A:#x} B={B:#x}"
    field = model.field_bytes(w)
    length = field if opcode == OP_INV else 3 * field

    if (A >> w) or (B >> w):
        expected = Status.ST_RANGE_ERROR
    elif A == 0 or B == 0:
        expected = Status.ST_ZERO_OPERAND
    else:
        expected = None

    if ct and outcome["cycles"] != model.ct_iterations(w):
        problems.append(f"{where}: {outcome['cycles']} cycles, not N_ct")

    if expected is not None:
        if outcome["status"] != expected:
            problems.append(f"{where}: status {outcome['status'].name}, expected {expected.name}")
        if (outcome["g"], outcome["b_a"], outcome["b_b"], outcome["inv"]) != (0, 0, 0, 0):
            problems.append(f"{where}: nonzero values on an operand error")
        wanted = bytes(length) if ct else b""
        if outcome["result"] != wanted:
            problems.append(f"{where}: result field wrong for an operand error")
        if not ct and (outcome["iterations"], outcome["cycles"]) != (0, 0):
            problems.append(f"{where}: fast operand error ran the reduction")
        return problems

    g = math.gcd(A, B)
    b_a, b_b = outcome["b_a"], outcome["b_b"]
    if outcome["g"] != g:
        problems.append(f"{where}: g {outcome['g']} != {g}")
    if b_a * A + b_b * B != g:
        problems.append(f"{where}: Bezout identity fails with {b_a}, {b_b}")
    limit = 1 << (w + 1)
    if not (-limit <= b_a < limit and -limit <= b_b < limit):
        problems.append(f"{where}: coefficient does not fit w + 2 bits")
    if not ct and outcome["cycles"] != outcome["iterations"] + model.ZERO_LAG:
        problems.append(f"{where}: fast run is not T + 2 updates")
    if not 1 <= outcome["iterations"] <= model.ct_iterations(w):
        problems.append(f"{where}: T = {outcome['iterations']} beyond N_ct")
    if len(outcome["result"]) != length:
        problems.append(f"{where}: result is {len(outcome['result'])} bytes")

    fields = [int.from_bytes(outcome["result"][i:i + field], "little", signed=True)
              for i in range(0, len(outcome["result"]), field)]
    if opcode == OP_XGCD:
        if outcome["status"] != Status.ST_DONE:
            problems.append(f"{where}: status {outcome['status'].name}")
        if fields != [g, b_a, b_b]:
            problems.append(f"{where}: result fields {fields}")
    elif g == 1:
        inverse = pow(A, -1, B) if B > 1 else 0
        if outcome["status"] != Status.ST_DONE or outcome["inv"] != inverse:
            problems.append(f"{where}: inverse {outcome['inv']} != {inverse}")
        if fields != [inverse]:
            problems.append(f"{where}: result field {fields}")
    else:
        if outcome["status"] != Status.ST_NOT_INVERTIBLE:
            problems.append(f"{where}: status {outcome['status'].name}, expected NOT_INVERTIBLE")
        if fields != [g]:
            problems.append(f"{where}: result field {fields}, expected g")
    return problems


def check_pair(opcode, ct, A, B, w, build_width, trace=True):
    outcome = model.job(opcode, ct, A, B, w, build_width)
    problems = check_job(outcome, opcode, ct, A, B, w)
    staged = outcome["staged"]
    if trace and outcome["reduction"] is not None:
        run = model.reduce(staged.a0, staged.b0, build_width, ct, w, trace=True)
        problems += check_trace(staged.a0, staged.b0, w, run)
        if run.iterations != model.iteration_profile(staged.a0, staged.b0, build_width)[0]:
            problems.append(f"({staged.a0}, {staged.b0}): iteration_profile disagrees")
    return outcome, problems


# EXHAUSTIVE W = 8
def exhaustive_rows(first_a):
    problems = []
    for A in range(first_a, 256, 8):
        for B in range(256):
            for opcode in (OP_XGCD, OP_INV):
                for ct in (0, 1):
                    outcome = model.job(opcode, ct, A, B, 8, 8)
                    problems += check_job(outcome, opcode, ct, A, B, 8)

            # one trace per staged pair covers both opcodes
            staged = model.stage(OP_XGCD, A, B, 8)
            if staged.op_status == Status.ST_DONE and not staged.swap and staged.power == 0:
                run = model.reduce(A, B, 8, trace=True)
                problems += check_trace(A, B, 8, run)
                if run.iterations != model.iteration_profile(A, B, 8)[0]:
                    problems.append(f"({A}, {B}): iteration_profile disagrees")
    return problems[:20]


class ExhaustiveW8(unittest.TestCase):

    def test_all_pairs(self):
        with multiprocessing.Pool(8) as pool:
            problems = sum(pool.map(exhaustive_rows, range(8)), [])
        self.assertEqual(problems, [])


# RANDOM PAIRS
class RandomPairs(unittest.TestCase):

    def run_random(self, w, count, seed):
        rng = random.Random(seed)
        problems = []
        for _ in range(count):
            A = rng.getrandbits(w)
            B = rng.getrandbits(w)
            if rng.random() < 0.25:
                shift = rng.randrange(w)
                A = (A << shift) & ((1 << w) - 1) or 1 << shift
                B = (B << shift) & ((1 << w) - 1) or 1 << shift
            for opcode in (OP_XGCD, OP_INV):
                for ct in (0, 1):
                    problems += check_pair(opcode, ct, A, B, w, w, trace=opcode == OP_XGCD)[1]
        self.assertEqual(problems[:10], [])

    def test_w64(self):
        self.run_random(64, 400, 64)

    def test_w256(self):
        self.run_random(256, 100, 256)

    def test_w1024(self):
        self.run_random(1024, 25, 1024)

    def test_narrow_job_in_wide_build(self):
        rng = random.Random(7)
        for _ in range(200):
            w = rng.randrange(8, 65)
            A, B = rng.getrandbits(w), rng.getrandbits(w)
            for ct in (0, 1):
                self.assertEqual(check_pair(OP_XGCD, ct, A, B, w, 1024)[1], [])


# CORNER CASES
class Corners(unittest.TestCase):

    def check(self, opcode, ct, A, B, w, build_width=None):
        outcome, problems = check_pair(opcode, ct, A, B, w, build_width or w)
        self.assertEqual(problems, [])
        return outcome

    def test_corner_file(self):
        cases = read_table(CORNERS)
        self.assertGreater(len(cases), 50)
        for opcode, ct, w, A, B in cases:
            with self.subTest(opcode=opcode, ct=ct, w=w, A=A, B=B):
                self.check(opcode, ct, A, B, w, max(w, 8))

    def test_common_power(self):
        for w in (8, 16, 64, 256, 1024):
            for power in (1, w // 2, w - 2, w - 1):
                for A, B in ((1, 1), (3, 1), (1, 3)):
                    if max(A, B) << power < 1 << w:
                        outcome = self.check(OP_XGCD, 0, A << power, B << power, w)
                        self.assertEqual(outcome["power"], power)
                        self.assertEqual(outcome["g"], 1 << power)
        outcome = self.check(OP_INV, 1, 2, 1 << 7, 8)
        self.assertEqual(outcome["status"], Status.ST_NOT_INVERTIBLE)
        self.assertEqual(outcome["inv"], 2)

    def test_equal_one_and_all_ones(self):
        for w in (8, 64, 1024):
            ones = (1 << w) - 1
            for ct in (0, 1):
                self.assertEqual(self.check(OP_XGCD, ct, ones, ones, w)["g"], ones)
                self.assertEqual(self.check(OP_XGCD, ct, 1, ones, w)["g"], 1)
                self.assertEqual(self.check(OP_XGCD, ct, ones, 1, w)["g"], 1)
                self.assertEqual(self.check(OP_INV, ct, ones - 1, ones, w)["inv"], ones - 1)
                self.assertEqual(self.check(OP_XGCD, ct, ones - 1, ones, w)["g"], 1)
                self.assertEqual(self.check(OP_XGCD, ct, 0x5a, 0x5a, w)["g"], 0x5a)

    def test_swap_cases(self):
        outcome = self.check(OP_XGCD, 0, 3, 4, 8)
        self.assertTrue(outcome["swap"])
        self.assertEqual((outcome["b_a"], outcome["b_b"]), (-1, 1))
        outcome = self.check(OP_XGCD, 0, 3, 8, 8)
        self.assertTrue(outcome["swap"])
        self.assertEqual((outcome["b_a"], outcome["b_b"]), (3, -1))
        for ct in (0, 1):
            outcome = self.check(OP_INV, ct, 3, 8, 8)
            self.assertEqual(outcome["inv"], 3)
            self.assertEqual(outcome["result"], bytes([3]) + bytes(15))
        self.check(OP_XGCD, 0, 7, 10, 8)

    def test_inverse_mod_even_rsa_modulus(self):
        rng = random.Random(65537)
        modulus = (rng.getrandbits(1023) | 1 << 1023) & ~1
        while math.gcd(65537, modulus) != 1:
            modulus += 2
        for ct in (0, 1):
            outcome = self.check(OP_INV, ct, 65537, modulus, 1024)
            self.assertEqual(outcome["inv"], pow(65537, -1, modulus))
            self.assertTrue(outcome["swap"])
        modulus = (1 << 1024) - 2
        self.assertEqual(self.check(OP_INV, 1, 65537, modulus, 1024)["inv"],
                         pow(65537, -1, modulus))

    def test_inverse_mod_one(self):
        for A in (1, 2, 255):
            for ct in (0, 1):
                outcome = self.check(OP_INV, ct, A, 1, 8)
                self.assertEqual((outcome["status"], outcome["inv"]), (Status.ST_DONE, 0))

    def test_operand_errors(self):
        for opcode in (OP_XGCD, OP_INV):
            for w in (8, 64, 1024):
                for A, B in ((0, 5), (5, 0), (0, 0), (1 << w, 5), (5, 1 << (w + 3)), (0, 1 << w)):
                    fast = self.check(opcode, 0, A, B, w)
                    slow = self.check(opcode, 1, A, B, w)
                    self.assertEqual(fast["result"], b"")
                    self.assertEqual(slow["result"], bytes(model.result_bytes(w, opcode)))
                    self.assertEqual(slow["cycles"], model.ct_iterations(w))
        self.assertEqual(model.job(OP_XGCD, 0, 0, 1 << 8, 8, 8)["status"], Status.ST_RANGE_ERROR)

    def test_review_case_2_255(self):
        run = model.reduce(2, 255, 8, trace=True)
        self.assertEqual(check_trace(2, 255, 8, run), [])
        peak = max(abs(step.numerator_v) for step in run.trace)
        self.assertEqual(peak, 4 * 255 + 4)
        self.assertGreaterEqual(peak, 1 << 10)  # wraps in a W + 3 bit pair
        self.check(OP_XGCD, 0, 2, 255, 8)
        self.check(OP_XGCD, 1, 2, 255, 8)

    def test_candidate_peaks(self):
        # found by searching all pairs at w = 8 for the largest selected candidates
        for a0, b0, peak_v, peak_w in PEAK_PAIRS:
            run = model.reduce(a0, b0, 8, trace=True)
            self.assertEqual(check_trace(a0, b0, 8, run), [])
            self.assertEqual(max(abs(step.numerator_v) for step in run.trace), peak_v)
            self.assertEqual(max(abs(step.numerator_w) for step in run.trace), peak_w)

    def test_ct_lag_cut_off(self):
        # T = N_ct leaves no room for lag updates
        outcome = self.check(OP_XGCD, 1, 14, 13, 4)
        run = outcome["reduction"]
        self.assertEqual(run.iterations, model.ct_iterations(4))
        self.assertEqual(run.updates, run.iterations)

    def test_ct_bound_small_widths(self):
        # every staged pair at w = 1 to 8 must reach zero within N_ct(w)
        over = []
        for w in range(1, 9):
            for a0 in range(1, 1 << w):
                for b0 in range(1, 1 << w, 2):
                    iterations = model.iteration_profile(a0, b0, 8)[0]
                    if iterations > model.ct_iterations(w):
                        over.append((w, a0, b0, iterations))
        self.assertEqual(over, [])

    def test_status_codes(self):
        self.assertEqual(Status.ST_NOT_INVERTIBLE, 0x01)
        self.assertEqual(Status.ST_RANGE_ERROR, 0x03)
        self.assertEqual(model.field_bytes(1024), 144)
        self.assertEqual(model.field_bytes(126), 16)
        self.assertEqual(model.field_bytes(127), 32)
        self.assertEqual(model.ct_iterations(1024), 1792)
        self.assertEqual(model.delta_bits(1024), 12)
        self.assertEqual(model.delta_bits(8), 5)


class DebugTrace(unittest.TestCase):

    def check_rows(self, opcode, A, B, w, build_width, ct=False):
        staged, rows = model.debug_trace(opcode, A, B, w, build_width, ct)
        g = math.gcd(A, B)
        a0, b0 = staged.a0, staged.b0
        self.assertEqual(a0 * b0 << 2 * staged.power, A * B)
        self.assertEqual(b0 % 2, 1)

        # start state and exact-integer identities after every update
        first = rows[0].state
        self.assertEqual((first.a, first.b, first.u, first.m, first.y, first.n),
                         (a0, b0, 1, 0, 0, 1))
        self.assertEqual(first.delta, a0.bit_length() - b0.bit_length())
        limit = 1 << (model.delta_bits(build_width) - 1)
        for index, row in enumerate(rows):
            state = row.state
            self.assertEqual(row.count, index)
            self.assertEqual(state.u * a0 + state.m * b0, state.a)
            self.assertEqual(state.y * a0 + state.n * b0, state.b)
            self.assertTrue(-limit <= state.delta < limit)

        # the first zero comes ZERO_LAG updates before the run ends or the holds begin
        zeros = [row.count for row in rows if row.state.a == 0 or row.state.b == 0]
        lag_end = min(zeros[0] + model.ZERO_LAG, len(rows) - 1)
        self.assertEqual(abs(rows[-1].state.a + rows[-1].state.b), g >> staged.power)
        self.assertEqual(zeros[0], model.job(opcode, ct, A, B, w, build_width)["iterations"])
        if ct:
            self.assertEqual(rows[-1].count, model.ct_iterations(w))
            self.assertTrue(all(row.state == rows[lag_end].state for row in rows[lag_end:]))
        else:
            self.assertEqual(lag_end, rows[-1].count)
        return staged, rows

    def test_random_pairs(self):
        rng = random.Random(11)
        for _ in range(200):
            w = rng.choice((8, 64, 256))
            A = rng.getrandbits(w) or 1
            B = rng.getrandbits(w) or 3
            self.check_rows(rng.choice(model.OPCODES), A, B, w, w, rng.random() < 0.3)

    def test_swap_and_power(self):
        staged, rows = self.check_rows(OP_XGCD, 3 << 5, 4 << 5, 64, 64)
        self.assertEqual((staged.a0, staged.b0, staged.power, staged.swap), (4, 3, 5, True))
        self.assertEqual(rows[1].state.a, 1)

    def test_operand_error_refused(self):
        with self.assertRaises(ValueError):
            model.debug_trace(OP_XGCD, 0, 5, 64, 64)

    def test_committed_trace_is_current(self):
        with open(debug_trace.DEFAULT_OUT) as handle:
            self.assertEqual(handle.read(), debug_trace.trace_text(64))


PEAK_PAIRS = (
    (2, 255, 1024, 8),
    (128, 123, 592, 616),  # largest candidate over b0, 4.81
    (251, 123, 592, 1208),  # largest over a0, 4.81
    (90, 253, 1192, 424),
)

if __name__ == "__main__":
    unittest.main()
