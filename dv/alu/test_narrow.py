# ==============================================================================
# test_narrow.py : narrowing tests of the ALU against the lane reference
# ==============================================================================

import os
from collections import Counter
from dataclasses import dataclass

import cocotb
import numpy as np

import alu_model as model
from alu_model import DT_BF16, DT_E4M3, DT_E5M2, DT_FP16, DT_FP32, DT_INT32, LANES
from pipe_bench import RESET, PipeBench

LATENCY = 2
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
RANDOM_BEATS = 6000

NARROW_TYPES = (DT_BF16, DT_FP16, DT_E4M3, DT_E5M2)
ALL_TYPES = NARROW_TYPES + (DT_FP32, DT_INT32)

# Fraction bits, smallest normal exponent and largest finite value
FORMAT = {
    DT_BF16: (7, -126, float.fromhex("0x1.fep127")),
    DT_FP16: (10, -14, 65504.0),
    DT_E4M3: (3, -6, 448.0),
    DT_E5M2: (2, -14, 57344.0),
}

SPECIALS = [0x0000_0000, 0x8000_0000, 0x7F80_0000, 0xFF80_0000, 0x7FC0_0000, 0x7FA0_0000, 0xFFC0_0001,
            0x0000_0001, 0x807F_FFFF, 0x0080_0000, 0x7F7F_FFFF, 0xFF7F_FFFF, 0x3F80_0000]


def float32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


@dataclass
class Beat:
    dtype: int
    data: list


class NarrowBench(PipeBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed, LATENCY)

    def idle_all(self):
        dut = self.dut
        dut.i_valid.value = 0
        dut.i_op.value = 0
        dut.i_int.value = 0
        dut.i_store.value = 0
        dut.i_forward_next.value = 0
        dut.i_acc.value = 0
        dut.i_data.value = 0
        dut.i_dtype.value = DT_FP32
        dut.i_lanes.value = 0
        self.drive_idle(valid=0)

    def drive_idle(self, valid):
        dut = self.dut
        dut.i_narrow_valid.value = valid
        dut.i_narrow_dtype.value = self.rng.choice(ALL_TYPES)
        dut.i_narrow_data.value = self.rng.getrandbits(32 * LANES)

    def drive(self, beat):
        dut = self.dut
        dut.i_narrow_valid.value = 1
        dut.i_narrow_dtype.value = beat.dtype
        dut.i_narrow_data.value = model.pack_lanes(beat.data)
        results, flags = model.narrow(beat.dtype, beat.data)
        return beat, results, flags

    def output_valid(self):
        return int(self.dut.o_narrow_valid.value)

    def compare(self, step_index, expected):
        dut = self.dut
        beat, results, flags = expected
        got_results = model.unpack_lanes(dut.o_narrow_data.value.to_unsigned())
        got_flags = dut.o_narrow_flags.value.to_unsigned()
        errors = []
        for lane in range(LANES):
            if got_results[lane] != results[lane]:
                errors.append(
                    f"step {step_index} lane {lane}: type {beat.dtype} data {beat.data[lane]:08x}: "
                    f"result {got_results[lane]:x}, expected {results[lane]:x}"
                )
        if got_flags != flags:
            errors.append(f"step {step_index}: type {beat.dtype}: flags {got_flags:04b}, expected {flags:04b}")
        return errors


def single_lane_beats(dtype, words):
    """One word per beat, rotating through the lanes, the rest zero."""
    beats = []
    for index, word in enumerate(words):
        data = [0] * LANES
        data[index % LANES] = word
        beats.append(Beat(dtype, data))
    return beats


# ==============================================================================
# Stimulus
# ==============================================================================

def boundary_words(dtype):
    """Largest finite, the ties around it, the subnormal range and ties at 1."""
    fraction_bits, min_exponent, largest = FORMAT[dtype]
    top_ulp = 2.0 ** (int(np.floor(np.log2(largest))) - fraction_bits)
    min_subnormal = 2.0 ** (min_exponent - fraction_bits)
    one_ulp = 2.0 ** -fraction_bits
    values = [
        largest,
        largest + top_ulp / 2,
        largest + top_ulp / 4,
        largest + 3 * top_ulp / 4,
        largest + top_ulp,
        largest * 2,
        2.0 ** min_exponent,
        2.0 ** min_exponent - min_subnormal,
        min_subnormal,
        min_subnormal / 2,
        min_subnormal / 4,
        3 * min_subnormal / 2,
        5 * min_subnormal / 2,
        3 * min_subnormal / 4,
        1.0 + one_ulp / 2,
        1.0 + 3 * one_ulp / 2,
        1.0 + one_ulp / 4,
        2.0 - one_ulp / 2,
    ]
    words = []
    for value in values:
        if np.isfinite(np.float32(value)):
            bits = float32_bits(value)
            words += [bits, bits | 0x8000_0000]
    return words + SPECIALS


def random_word(rng, dtype):
    if rng.random() < 0.05:
        return rng.choice(SPECIALS)
    if rng.random() < 0.1 or dtype not in FORMAT:
        return rng.getrandbits(32)
    fraction_bits, min_exponent, largest = FORMAT[dtype]
    top_exponent = int(np.floor(np.log2(largest)))
    exponent = rng.randint(min_exponent - fraction_bits - 3, top_exponent + 2) + 127
    exponent = min(max(exponent, 0), 254)
    fraction = rng.getrandbits(23)
    if rng.random() < 0.3:
        # An exact tie at the target precision
        dropped = 23 - fraction_bits
        fraction = (fraction >> dropped << dropped) | (1 << (dropped - 1))
    return (rng.getrandbits(1) << 31) | (exponent << 23) | fraction


def random_beat(rng):
    dtype = rng.choice(ALL_TYPES + NARROW_TYPES)
    return Beat(dtype, [random_word(rng, dtype) for _ in range(LANES)])


# ==============================================================================
# Tests
# ==============================================================================

@cocotb.test()
async def test_narrow_directed(dut):
    """Range edges, ties, subnormals, saturation, infinities and NaNs of each
    narrow type, one lane at a time."""
    bench = NarrowBench(dut, SEED)
    await bench.start()
    steps = []
    for dtype in NARROW_TYPES:
        steps += single_lane_beats(dtype, boundary_words(dtype))
    await bench.run(steps)
    bench.finish(len(steps))


@cocotb.test()
async def test_narrow_pass_through(dut):
    """FP32 and INT32 leave the lanes unchanged and raise nothing."""
    bench = NarrowBench(dut, SEED)
    await bench.start()
    rng = bench.rng
    steps = [Beat(rng.choice((DT_FP32, DT_INT32)), [rng.choice(SPECIALS + [rng.getrandbits(32)])
                                                    for _ in range(LANES)]) for _ in range(100)]
    await bench.run(steps)
    bench.finish(len(steps))


@cocotb.test()
async def test_narrow_random_full_rate(dut):
    """Random type mix on every cycle, with outcomes counted per type."""
    bench = NarrowBench(dut, SEED)
    await bench.start()
    beats = [random_beat(bench.rng) for _ in range(RANDOM_BEATS)]

    coverage = Counter()
    for beat in beats:
        if beat.dtype not in FORMAT:
            continue
        for word in beat.data:
            result, flags = model.narrow_lane(beat.dtype, word)
            width = 16 if beat.dtype in (DT_BF16, DT_FP16) else 8
            exponent_bits = {DT_BF16: 8, DT_FP16: 5, DT_E4M3: 4, DT_E5M2: 5}[beat.dtype]
            exponent = (result >> (width - 1 - exponent_bits)) & ((1 << exponent_bits) - 1)
            if flags & model.FLAG_SATURATED:
                coverage[(beat.dtype, "saturated")] += 1
            if flags & model.FLAG_OVERFLOW:
                coverage[(beat.dtype, "overflow")] += 1
            if flags & model.FLAG_INEXACT:
                coverage[(beat.dtype, "inexact")] += 1
            if exponent == 0 and result & ((1 << (width - 1 - exponent_bits)) - 1):
                coverage[(beat.dtype, "subnormal")] += 1
    dut._log.info("narrowing coverage: %s", dict(sorted(coverage.items())))
    for dtype in NARROW_TYPES:
        for outcome in ("inexact", "subnormal"):
            assert coverage[(dtype, outcome)] >= 100, f"type {dtype} {outcome} hit {coverage[(dtype, outcome)]} times"
        outcome = "saturated" if dtype in (DT_E4M3, DT_E5M2) else "overflow"
        assert coverage[(dtype, outcome)] >= 50, f"type {dtype} {outcome} hit {coverage[(dtype, outcome)]} times"

    await bench.run(beats)
    bench.finish(RANDOM_BEATS)


@cocotb.test()
async def test_narrow_valid_and_reset(dut):
    """o_narrow_valid follows its input by exactly two cycles, with idle
    cycles and resets in mid-traffic."""
    bench = NarrowBench(dut, SEED)
    await bench.start()
    rng = bench.rng
    steps = []
    for _ in range(2000):
        roll = rng.random()
        if roll < 0.01:
            steps += [RESET] * rng.randint(1, 3)
            steps.append(random_beat(rng))
        elif roll < 0.45:
            steps.append(None)
        else:
            steps.append(random_beat(rng))
    await bench.run(steps)
    bench.finish(800)
