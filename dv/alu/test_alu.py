# ==============================================================================
# test_alu.py : ALU merge tests against softfloat and Python integers
# ==============================================================================

import os
import random
from collections import Counter, deque
from dataclasses import dataclass

import cocotb

import alu_model as model
from alu_model import (
    DT_BF16, DT_E4M3, DT_E5M2, DT_FP16, DT_FP32, DT_INT32, LANES, OP_MAX, OP_MIN, OP_SUM,
)
from pipe_bench import RESET, PipeBench
from test_narrow import boundary_words

LATENCY = 5
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
RANDOM_OPERATIONS = 24000

POSITIVE_INF = 0x7F80_0000
NEGATIVE_INF = 0xFF80_0000
LARGEST = 0x7F7F_FFFF
ONE = 0x3F80_0000
QUIET = 0x7FC0_0000
SIGNALLING = 0x7FA0_0000

NARROW_TYPES = (DT_BF16, DT_FP16, DT_E4M3, DT_E5M2)
ALL_LANES = (1 << LANES) - 1


def fp32(sign, exponent, fraction):
    return (sign << 31) | (exponent << 23) | fraction


def effective_exponent(word):
    return max((word >> 23) & 0xFF, 1)


def is_finite(word):
    return (word >> 23) & 0xFF != 0xFF


# ==============================================================================
# Driver and scoreboard
# ==============================================================================

@dataclass
class Operation:
    op: int
    is_int: bool
    store: bool
    acc: list
    data: list
    dtype: int = None
    lanes: int = None
    forward: bool = False


def random_dtype(rng, is_int):
    """Mostly the type that the bank pairs with the operation, sometimes any."""
    if rng.random() < 0.1:
        return rng.choice(NARROW_TYPES + (DT_FP32, DT_INT32))
    if is_int:
        return DT_INT32
    return rng.choice(NARROW_TYPES + NARROW_TYPES + (DT_FP32,))


def random_lanes(rng):
    roll = rng.random()
    if roll < 0.2:
        return ALL_LANES
    if roll < 0.5:
        return (1 << rng.randint(1, LANES)) - 1
    if roll < 0.55:
        return 0
    return rng.getrandbits(LANES)


FLAG_NAMES = {model.FLAG_SATURATED: "saturated", model.FLAG_INEXACT: "inexact",
              model.FLAG_OVERFLOW: "overflow", model.FLAG_INVALID: "invalid"}


class AluBench(PipeBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed, LATENCY)
        self.narrow_coverage = Counter()
        self.narrow_due = None
        self.forwarded = 0
        self.forward_ahead = deque()

    def count_narrowing(self, dtype, lane_flags, narrowed):
        """Narrowing outcomes of each type, and how often the lane mask mattered."""
        if dtype not in NARROW_TYPES:
            return
        for flag, name in FLAG_NAMES.items():
            if narrowed & flag:
                self.narrow_coverage[(dtype, name)] += 1
        if not narrowed:
            self.narrow_coverage[(dtype, "none")] += 1
        unmasked = 0
        for lane_flag in lane_flags:
            unmasked |= lane_flag
        if narrowed != unmasked:
            self.narrow_coverage["masked"] += 1

    def idle_all(self):
        dut = self.dut
        dut.i_narrow_valid.value = 0
        dut.i_narrow_dtype.value = model.DT_FP32
        dut.i_narrow_data.value = 0
        self.drive_idle(valid=0)

    def drive_idle(self, valid):
        dut = self.dut
        dut.i_valid.value = valid
        dut.i_op.value = self.rng.choice((OP_SUM, OP_MIN, OP_MAX))
        dut.i_int.value = self.rng.getrandbits(1)
        dut.i_store.value = self.rng.getrandbits(1)
        self.drive_forward_next()
        dut.i_acc.value = self.rng.getrandbits(32 * LANES)
        dut.i_data.value = self.rng.getrandbits(32 * LANES)
        dut.i_dtype.value = self.rng.randrange(6)
        dut.i_lanes.value = self.rng.getrandbits(LANES)

    def drive(self, operation):
        dut = self.dut
        if operation.dtype is None:
            operation.dtype = random_dtype(self.rng, operation.is_int)
        if operation.lanes is None:
            operation.lanes = random_lanes(self.rng)
        dut.i_valid.value = 1
        dut.i_op.value = operation.op
        dut.i_int.value = int(operation.is_int)
        dut.i_store.value = int(operation.store)
        dut.i_acc.value = model.pack_lanes(operation.acc)
        self.drive_forward_next()
        dut.i_data.value = model.pack_lanes(operation.data)
        dut.i_dtype.value = operation.dtype
        dut.i_lanes.value = operation.lanes

        # A forwarded operation takes the reference result of the operation
        # one latency back, and i_acc carries noise that must not be used
        if operation.forward:
            earlier, _ = self.history[0]
            if earlier is None or any(reset for _, reset in self.history):
                self.errors.append("a forwarded operation without a result to take")
            else:
                operation.acc = list(earlier[1])
                dut.i_acc.value = self.rng.getrandbits(32 * LANES)
                self.forwarded += 1

        results, flags = model.merge(operation.op, operation.is_int, operation.store, operation.acc, operation.data)
        lane_flags = model.lane_flag_list(operation.dtype, results)
        narrowed = 0
        for lane, lane_flag in enumerate(lane_flags):
            if operation.lanes >> lane & 1:
                narrowed |= lane_flag
        self.count_narrowing(operation.dtype, lane_flags, narrowed)
        return operation, results, flags, narrowed

    def output_valid(self):
        return int(self.dut.o_valid.value)

    # The narrowing flags leave one cycle after the result, so each output's
    # flags are compared in the next cycle, and every run ends one idle cycle
    # later to reach the last of them
    def check(self, step_index):
        if self.narrow_due is not None:
            self.errors += self.compare_narrow(*self.narrow_due)
            self.narrow_due = None
        super().check(step_index)

    async def run(self, steps):
        steps = list(steps) + [None]
        self.plan_forwarding(steps)
        await super().run(steps)

    def plan_forwarding(self, steps):
        """Keep a forward only where the step one latency back is an operation
        with no reset since, and queue each step's i_forward_next, which
        announces the step after it. None leaves it free. The last step of a
        run announces the first of the next, which is never forwarded."""
        for index, step in enumerate(steps):
            if isinstance(step, Operation) and step.forward:
                window = steps[max(index - LATENCY, 0):index]
                step.forward = index >= LATENCY and isinstance(window[0], Operation) and \
                    RESET not in window
        flags = [step.forward if isinstance(step, Operation) else None for step in steps[1:]]
        self.forward_ahead = deque(flags + [None] * LATENCY + [False])

    def drive_forward_next(self):
        flag = self.forward_ahead.popleft() if self.forward_ahead else None
        if flag is None:
            flag = self.rng.getrandbits(1)
        self.dut.i_forward_next.value = int(flag)

    def compare_narrow(self, step_index, operation, results, narrowed):
        got_narrowed = self.dut.o_merge_narrow_flags.value.to_unsigned()
        if got_narrowed == narrowed:
            return []
        lanes = [lane for lane in range(LANES) if operation.lanes >> lane & 1]
        raising = [f"{lane}:{results[lane]:08x}" for lane in lanes
                   if model.lane_flags(operation.dtype, [results[lane]], 1)]
        return [
            f"step {step_index}: op {operation.op} int {operation.is_int} "
            f"store {operation.store} type {operation.dtype} lanes {operation.lanes:08x}: "
            f"narrowing flags {got_narrowed:04b}, expected {narrowed:04b}, "
            f"raising lanes {raising[:6]}"
        ]

    def compare(self, step_index, expected):
        dut = self.dut
        operation, results, flags, narrowed = expected
        got_results = model.unpack_lanes(dut.o_result.value.to_unsigned())
        got_flags = dut.o_flags.value.to_unsigned()
        self.narrow_due = (step_index, operation, results, narrowed)
        errors = []
        for lane in range(LANES):
            if got_results[lane] != results[lane]:
                errors.append(
                    f"step {step_index} lane {lane}: op {operation.op} int {operation.is_int} "
                    f"store {operation.store} acc {operation.acc[lane]:08x} "
                    f"data {operation.data[lane]:08x}: result {got_results[lane]:08x}, "
                    f"expected {results[lane]:08x}"
                )
        if got_flags != flags:
            errors.append(
                f"step {step_index}: op {operation.op} int {operation.is_int} "
                f"store {operation.store}: flags {got_flags:04b}, expected {flags:04b}"
            )
        return errors


def single_lane_steps(cases, op, is_int):
    """One case per beat, rotating through the lanes, the other lanes holding
    the operator's identity. Every case also runs with its operands swapped."""
    filler = model.identity(op, is_int)
    steps = []
    for index, (a, b) in enumerate(cases + [(b, a) for a, b in cases]):
        lane = index % LANES
        acc = [filler] * LANES
        data = [filler] * LANES
        acc[lane] = a
        data[lane] = b
        steps.append(Operation(op, is_int, False, acc, data))
    return steps


def packed_steps(cases, op, is_int):
    """The same cases 32 to a beat, at full rate."""
    steps = []
    for start in range(0, len(cases), LANES):
        chunk = (cases[start:start + LANES] * LANES)[:LANES]
        steps.append(Operation(op, is_int, False, [a for a, _ in chunk], [b for _, b in chunk]))
    return steps


# ==============================================================================
# Directed cases
# ==============================================================================

def fp_sum_cases():
    cases = [
        # signed zeros and exact cancellation
        (0x0000_0000, 0x0000_0000),
        (0x8000_0000, 0x8000_0000),
        (0x0000_0000, 0x8000_0000),
        (ONE, 0xBF80_0000),
        (0x0000_0001, 0x8000_0001),
        (LARGEST, 0xFF7F_FFFF),
        (0x8000_0000, ONE),
        (0x8000_0000, 0x8000_0001),
        # subnormal in and out
        (0x0000_0001, 0x0000_0001),
        (0x007F_FFFF, 0x0000_0001),
        (0x0040_0000, 0x0040_0000),
        (0x0080_0000, 0x8000_0001),
        (0x0080_0001, 0x8080_0000),
        (0x0080_0000, 0x807F_FFFF),
        (0x00FF_FFFF, 0x8080_0000),
        (0x0123_4567, 0x8123_4566),
        (ONE, 0x0000_0001),
        (0x8080_0000, 0x0000_0003),
        # round to nearest even
        (ONE, 0x3380_0000),
        (0x3F80_0001, 0x3380_0000),
        (ONE, 0x3380_0001),
        (ONE, 0xB300_0000),
        (ONE, 0xB380_0000),
        (0x3F80_0003, 0x3380_0000),
        (0x4B00_0000, 0x3F00_0000),
        (0x4B00_0001, 0x3F00_0000),
        # carry into the exponent
        (0x3FFF_FFFF, 0x3380_0000),
        (0x3FC0_0000, 0x3FC0_0000),
        (0x3FFF_FFFF, 0x3FFF_FFFF),
        (0x007F_FFFF, 0x007F_FFFF),
        (0x4B7F_FFFF, 0x3F80_0000),
        # overflow to infinity and just short of it
        (LARGEST, LARGEST),
        (LARGEST, 0x7380_0000),
        (LARGEST, 0x7300_0000),
        (LARGEST, 0x72FF_FFFF),
        (0xFF7F_FFFF, 0xFF7F_FFFF),
        (0x7F00_0000, 0x7F00_0000),
        (0x7F7F_FFFE, 0x7300_0000),
        # massive cancellation
        (0x3F80_0001, 0xBF80_0000),
        (0x4B00_0001, 0xCB00_0000),
        (0x3FFF_FFFF, 0xBFFF_FFFE),
        (0x4000_0000, 0xBFFF_FFFF),
        (0x0100_0000, 0x80FF_FFFF),
        # infinities
        (POSITIVE_INF, NEGATIVE_INF),
        (POSITIVE_INF, POSITIVE_INF),
        (NEGATIVE_INF, NEGATIVE_INF),
        (POSITIVE_INF, ONE),
        (0xBF80_0000, NEGATIVE_INF),
        (POSITIVE_INF, LARGEST),
        (NEGATIVE_INF, 0x8000_0000),
        # NaNs
        (QUIET, ONE),
        (0xFFC0_0000, 0x0000_0000),
        (0x7FC1_2345, POSITIVE_INF),
        (SIGNALLING, ONE),
        (0x7F80_0001, NEGATIVE_INF),
        (0xFF80_0001, 0x8000_0000),
        (SIGNALLING, QUIET),
        (QUIET, QUIET),
        (SIGNALLING, 0x0000_0001),
    ]

    # Every alignment distance, both signs, random fractions
    rng = random.Random(SEED)
    for distance in range(0, 36):
        for signs in ((0, 0), (0, 1)):
            a = fp32(signs[0], 150, rng.getrandbits(23))
            b = fp32(signs[1], 150 - distance, rng.getrandbits(23))
            cases.append((a, b))
    return cases


def fp_min_max_cases():
    return [
        (0x8000_0000, 0x0000_0000),
        (0x0000_0000, 0x8000_0000),
        (0x8000_0000, 0x8000_0000),
        (0x0000_0000, 0x0000_0000),
        (ONE, 0x4000_0000),
        (0xBF80_0000, 0xC000_0000),
        (0xBF80_0000, ONE),
        (0xBF80_0001, 0xBF80_0000),
        (0x3F80_0001, ONE),
        (0x4120_0000, 0x4120_0000),
        (0x0000_0001, 0x8000_0001),
        (0x8000_0001, 0x8000_0002),
        (0x0000_0001, 0x0000_0000),
        (0x8000_0001, 0x8000_0000),
        (POSITIVE_INF, NEGATIVE_INF),
        (POSITIVE_INF, LARGEST),
        (NEGATIVE_INF, 0xFF7F_FFFF),
        (QUIET, ONE),
        (ONE, QUIET),
        (SIGNALLING, ONE),
        (ONE, 0xFF80_0001),
        (QUIET, SIGNALLING),
        (0xFFC0_0000, NEGATIVE_INF),
        (QUIET, QUIET),
    ]


def int_cases():
    return [
        (0x7FFF_FFFF, 0x0000_0001),
        (0x8000_0000, 0xFFFF_FFFF),
        (0xFFFF_FFFF, 0x0000_0001),
        (0x8000_0000, 0x8000_0000),
        (0x7FFF_FFFF, 0x7FFF_FFFF),
        (0x7FFF_FFFF, 0x8000_0000),
        (0xFFFF_FFFF, 0x0000_0000),
        (0x0000_0005, 0x0000_0005),
        (0xFFFF_FFFB, 0x0000_0005),
        (0x8000_0001, 0x8000_0000),
        (0x7F80_0001, 0x7FA0_0000),
        (0xFFC0_0000, 0x0000_0001),
    ]


# ==============================================================================
# Random stimulus
# ==============================================================================

SPECIALS = [0, 0x8000_0000, POSITIVE_INF, NEGATIVE_INF, QUIET, SIGNALLING, 0xFFC0_0001, LARGEST, 1]


def random_fp_pair(rng):
    style = rng.choices(
        ("spread", "cancel", "tiny", "huge", "special", "equal", "raw"),
        weights=(50, 14, 10, 8, 4, 4, 10),
    )[0]
    if style == "spread":
        a_exponent = rng.randint(0, 254)
        b_exponent = min(max(a_exponent + rng.randint(-40, 40), 0), 254)
        a = fp32(rng.getrandbits(1), a_exponent, rng.getrandbits(23))
        b = fp32(rng.getrandbits(1), b_exponent, rng.getrandbits(23))
    elif style == "cancel":
        a_exponent = rng.randint(1, 254)
        b_exponent = a_exponent - rng.choice((0, 0, 1))
        fraction = rng.getrandbits(23)
        noise = rng.getrandbits(rng.randint(0, 23))
        a = fp32(rng.getrandbits(1), a_exponent, fraction)
        b = fp32(a >> 31 ^ 1, b_exponent, fraction ^ noise)
    elif style == "tiny":
        a = fp32(rng.getrandbits(1), rng.randint(0, 3), rng.getrandbits(23))
        b = fp32(rng.getrandbits(1), rng.randint(0, 3), rng.getrandbits(23))
    elif style == "huge":
        sign = rng.getrandbits(1)
        a = fp32(sign, rng.randint(250, 254), rng.getrandbits(23))
        b = fp32(sign ^ (rng.random() < 0.2), rng.randint(250, 254), rng.getrandbits(23))
    elif style == "special":
        a = rng.choice(SPECIALS)
        b = rng.choice(SPECIALS) if rng.random() < 0.5 else rng.getrandbits(32)
    elif style == "equal":
        a = rng.getrandbits(32)
        b = a if rng.random() < 0.5 else a ^ 0x8000_0000
    else:
        a = rng.getrandbits(32)
        b = rng.getrandbits(32)
    return (a, b) if rng.random() < 0.5 else (b, a)


def random_int_pair(rng):
    extremes = (0, 1, 0xFFFF_FFFF, 0x7FFF_FFFF, 0x8000_0000, 0x8000_0001, 0x7FFF_FFFE)
    a = rng.choice(extremes) if rng.random() < 0.2 else rng.getrandbits(32)
    b = rng.choice(extremes) if rng.random() < 0.2 else rng.getrandbits(32)
    return a, b


def random_operation(rng):
    op = rng.choice((OP_SUM, OP_MIN, OP_MAX))
    is_int = rng.random() < 0.25
    store = rng.random() < 0.08
    pairs = [random_int_pair(rng) if is_int else random_fp_pair(rng) for _ in range(LANES)]
    return Operation(op, is_int, store, [a for a, _ in pairs], [b for _, b in pairs],
                     random_dtype(rng, is_int), random_lanes(rng))


def sum_coverage(operations):
    """Alignment distances and outcomes of the FP32 sums, from the reference."""
    coverage = Counter()
    for operation in operations:
        if operation.store or operation.is_int or operation.op != OP_SUM:
            continue
        for a, b in zip(operation.acc, operation.data):
            if not (is_finite(a) and is_finite(b)):
                coverage["special"] += 1
                continue
            distance = abs(effective_exponent(a) - effective_exponent(b))
            coverage[f"shift {min(distance, 32)}"] += 1
            result, flags = model.fp32_sum(a, b)
            exponent = (result >> 23) & 0xFF
            if flags & model.FLAG_OVERFLOW:
                coverage["overflow"] += 1
            if flags & model.FLAG_INEXACT:
                coverage["inexact"] += 1
            if exponent == 0 and result & 0x7F_FFFF:
                coverage["subnormal result"] += 1
            if result & 0x7FFF_FFFF == 0 and (a | b) & 0x7FFF_FFFF:
                coverage["cancelled to zero"] += 1
            if exponent and exponent + 10 < max(effective_exponent(a), effective_exponent(b)):
                coverage["deep cancellation"] += 1
    return coverage


def narrow_flag_steps(rng):
    """Each boundary word of each narrow type as one lane of the result, that
    lane inside and outside i_lanes, and every type given the same words."""
    steps = []
    for dtype in NARROW_TYPES:
        for index, word in enumerate(boundary_words(dtype)):
            lane = index % LANES
            op = (OP_SUM, OP_MIN, OP_MAX)[index % 3]
            store = index % 4 == 0
            for inside in (True, False):
                for kind in (dtype, rng.choice((DT_FP32, DT_INT32))):
                    # The identity leaves the word as the lane's result, the
                    # other lanes hold zero
                    acc = [model.identity(op, False)] * LANES
                    data = [0] * LANES
                    data[lane] = word
                    lanes = rng.getrandbits(LANES) | (1 << lane)
                    if not inside:
                        lanes ^= 1 << lane
                    steps.append(Operation(op, False, store, acc, data, kind, lanes))
    return steps


def result_not_input_steps():
    """Flags follow the result: operands that raise with a result that does
    not, and operands that do not with a result that does."""
    # Operands held exactly whose sum rounds past the largest finite value
    beyond = {
        DT_BF16: (0x7F7F_0000, 0x7B00_0000),
        DT_FP16: (0x4700_0000, 0x4700_0000),
        DT_E4M3: (0x4380_0000, 0x4380_0000),
        DT_E5M2: (0x4720_0000, 0x4720_0000),
    }
    # 1000.25 is inexact or out of range in every narrow type
    raising = 0x447A_1000
    steps = []
    for dtype in NARROW_TYPES:
        acc = [raising | (lane & 1) << 31 for lane in range(LANES)]
        steps.append(Operation(OP_SUM, False, False, acc, [word ^ 0x8000_0000 for word in acc], dtype, ALL_LANES))
        steps.append(Operation(OP_MIN, False, False, [raising] * LANES, [ONE] * LANES, dtype, ALL_LANES))
        steps.append(Operation(OP_MAX, False, False, [raising | 0x8000_0000] * LANES, [0xBF80_0000] * LANES,
                               dtype, ALL_LANES))
        first, second = beyond[dtype]
        steps.append(Operation(OP_SUM, False, False, [first] * LANES, [second] * LANES, dtype, ALL_LANES))
    return steps


# ==============================================================================
# Tests
# ==============================================================================

@cocotb.test()
async def test_fp_sum_directed(dut):
    """FP32 sum corners, one lane at a time and then 32 to a beat."""
    bench = AluBench(dut, SEED)
    await bench.start()
    cases = fp_sum_cases()
    await bench.run(single_lane_steps(cases, OP_SUM, False))
    await bench.run(packed_steps(cases, OP_SUM, False))
    bench.finish(2 * len(cases))


@cocotb.test()
async def test_fp_min_max_directed(dut):
    """FP32 min and max with NaNs, signed zeros, infinities and subnormals."""
    bench = AluBench(dut, SEED)
    await bench.start()
    cases = fp_min_max_cases()
    for op in (OP_MIN, OP_MAX):
        await bench.run(single_lane_steps(cases, op, False))
        await bench.run(packed_steps(cases, op, False))
    bench.finish(4 * len(cases))


@cocotb.test()
async def test_int_directed(dut):
    """INT32 wraparound, extremes and signed order, with no flags."""
    bench = AluBench(dut, SEED)
    await bench.start()
    cases = int_cases()
    for op in (OP_SUM, OP_MIN, OP_MAX):
        await bench.run(single_lane_steps(cases, op, True))
    bench.finish(3 * 2 * len(cases))


@cocotb.test()
async def test_store(dut):
    """A store returns its data bit for bit, NaNs included, with no flags."""
    bench = AluBench(dut, SEED)
    await bench.start()
    rng = bench.rng
    steps = []
    for index in range(200):
        data = [rng.choice(SPECIALS) if rng.random() < 0.3 else rng.getrandbits(32) for _ in range(LANES)]
        acc = [rng.choice(SPECIALS) for _ in range(LANES)]
        steps.append(Operation(rng.choice((OP_SUM, OP_MIN, OP_MAX)), bool(index & 1), True, acc, data))
    await bench.run(steps)
    bench.finish(len(steps))


@cocotb.test()
async def test_identity(dut):
    """The identity of each operator and type leaves the data unchanged."""
    bench = AluBench(dut, SEED)
    await bench.start()
    rng = bench.rng
    steps = []
    for op in (OP_SUM, OP_MIN, OP_MAX):
        for is_int in (False, True):
            for _ in range(20):
                data = [rng.getrandbits(32) for _ in range(LANES)]
                if not is_int:
                    data = [QUIET if model.is_nan(word) else word for word in data]
                steps.append(Operation(op, is_int, False, [model.identity(op, is_int)] * LANES, data))
    for step in steps:
        results, _ = model.merge(step.op, step.is_int, False, step.acc, step.data)
        assert results == step.data, "identity table disagrees with the reference"
    await bench.run(steps)
    bench.finish(len(steps))


@cocotb.test()
async def test_random_full_rate(dut):
    """Random operator, type and store mix on every cycle."""
    bench = AluBench(dut, SEED)
    await bench.start()
    operations = [random_operation(bench.rng) for _ in range(RANDOM_OPERATIONS)]

    coverage = sum_coverage(operations)
    dut._log.info("FP32 sum coverage: %s", dict(sorted(coverage.items())))
    for distance in range(33):
        assert coverage[f"shift {distance}"] >= 50, f"alignment distance {distance} hit {coverage[f'shift {distance}']} times"
    for outcome in ("overflow", "inexact", "subnormal result", "cancelled to zero", "deep cancellation", "special"):
        assert coverage[outcome] >= 50, f"{outcome} hit {coverage[outcome]} times"

    await bench.run(operations)
    bench.finish(RANDOM_OPERATIONS)

    coverage = bench.narrow_coverage
    dut._log.info("narrowing flag coverage: %s", dict(sorted(coverage.items(), key=str)))
    for dtype in NARROW_TYPES:
        limit = "saturated" if dtype in (DT_E4M3, DT_E5M2) else "overflow"
        for outcome in ("none", "inexact", "invalid", limit):
            assert coverage[(dtype, outcome)] >= 20, f"type {dtype} {outcome} hit {coverage[(dtype, outcome)]} times"
    assert coverage["masked"] >= 200, f"lane mask changed the flags {coverage['masked']} times"


@cocotb.test()
async def test_forward_chains(dut):
    """Operations that take the result of the operation one latency back in
    place of i_acc, in chains, beside idle cycles and resets."""
    bench = AluBench(dut, SEED)
    await bench.start()
    rng = bench.rng
    steps = []
    for _ in range(4000):
        roll = rng.random()
        if roll < 0.005:
            steps += [RESET] * rng.randint(1, 3)
        elif roll < 0.1:
            steps.append(None)
        else:
            operation = random_operation(rng)
            operation.forward = rng.random() < 0.7
            steps.append(operation)
    await bench.run(steps)
    bench.finish(3000)
    assert bench.forwarded >= 2000, f"only {bench.forwarded} operations forwarded"
    dut._log.info(f"{bench.forwarded} forwarded operations")


@cocotb.test()
async def test_valid_and_reset(dut):
    """o_valid follows i_valid by exactly the latency, with idle cycles and
    resets in mid-traffic, and an operation on the first cycle after each."""
    bench = AluBench(dut, SEED)
    await bench.start()
    rng = bench.rng
    steps = []
    for _ in range(3000):
        roll = rng.random()
        if roll < 0.01:
            steps += [RESET] * rng.randint(1, 3)
            steps.append(random_operation(rng))
        elif roll < 0.45:
            steps.append(None)
        else:
            steps.append(random_operation(rng))
    await bench.run(steps)
    bench.finish(1000)


@cocotb.test()
async def test_narrow_flags_directed(dut):
    """o_narrow_flags for range edges, ties, subnormals, infinities and NaNs
    of each type, one lane inside or outside i_lanes, and flags taken from
    the result rather than the operands."""
    bench = AluBench(dut, SEED)
    await bench.start()
    steps = narrow_flag_steps(bench.rng)
    raising = 0
    for step in steps:
        results, _ = model.merge(step.op, step.is_int, step.store, step.acc, step.data)
        raising += bool(model.lane_flags(step.dtype, results, step.lanes))
    assert raising >= len(steps) // 8, f"only {raising} of {len(steps)} steps raise a flag"

    checks = result_not_input_steps()
    for step in checks:
        results, _ = model.merge(step.op, step.is_int, step.store, step.acc, step.data)
        operands = model.lane_flags(step.dtype, step.acc, ALL_LANES)
        assert bool(operands) != bool(model.lane_flags(step.dtype, results, ALL_LANES)), \
            "a result case whose operands and result agree"
    steps += checks
    await bench.run(steps)
    bench.finish(len(steps))
