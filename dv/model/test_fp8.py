# ==============================================================================
# test_fp8.py : FP8 narrowing reference against ml-dtypes
# ==============================================================================

import os
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

from model import DType, Flag
from model.fp8 import FP8_FORMATS, fp8_value, narrow_fp8

SEED         = int(os.environ.get("SEED", "1"))
RANDOM_WORDS = 200_000

ML_TYPE = {
    DType.E4M3: ml_dtypes.float8_e4m3fn,
    DType.E5M2: ml_dtypes.float8_e5m2,
}

FP8_TYPES = [DType.E4M3, DType.E5M2]

SATURATED = int(Flag.SATURATED)
INEXACT   = int(Flag.INEXACT)
INVALID   = int(Flag.INVALID)

SPECIAL_WORDS = [
    0x0000_0000, 0x8000_0000, 0x7F80_0000, 0xFF80_0000, 0x7FC0_0000, 0xFFC0_0000,
    0x7F80_0001, 0xFF80_0001, 0x7FBF_FFFF, 0x7FFF_FFFF, 0x0000_0001, 0x8000_0001,
    0x0040_0000, 0x007F_FFFF, 0x807F_FFFF, 0x0080_0000, 0x7F7F_FFFF, 0xFF7F_FFFF,
]


# ------------------------------------------------------------------------------
# Helpers
# ------------------------------------------------------------------------------


def words_of(values) -> np.ndarray:
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def with_signs(words) -> np.ndarray:
    words = np.asarray(words, dtype=np.uint32) & np.uint32(0x7FFF_FFFF)
    return np.concatenate([words, words | np.uint32(0x8000_0000)])


def neighbors(values) -> np.ndarray:
    """FP32 values with the FP32 values on each side."""
    values = np.asarray(values, dtype=np.float32)
    up = np.nextafter(values, np.float32(np.inf))
    down = np.nextafter(values, np.float32(-np.inf))
    return words_of(np.concatenate([values, up, down]))


def code_values(dtype) -> np.ndarray:
    """Every positive finite code, then the next step above the largest."""
    form = FP8_FORMATS[dtype]
    codes = np.arange(form.largest + 1, dtype=np.uint8)
    values = codes.view(ML_TYPE[dtype]).astype(np.float64)
    return np.append(values, 2 * values[-1] - values[-2])


def ml_reference(dtype, words: np.ndarray):
    """ml-dtypes rounding with the specification's rules at the edges laid over it."""
    form = FP8_FORMATS[dtype]
    values = words.view(np.float32)
    with np.errstate(over="ignore", invalid="ignore"):
        rounded = values.astype(ML_TYPE[dtype])
        back = rounded.astype(np.float32)
    bits = rounded.view(np.uint8).astype(np.int64)
    flags = np.zeros(len(words), dtype=np.int64)
    sign = (words >> 31).astype(np.int64) << 7

    finite = np.isfinite(values)
    with np.errstate(invalid="ignore"):
        changed = back != values
    beyond = finite & ~np.isfinite(back)
    bits[beyond] = sign[beyond] | form.largest
    flags[beyond] = SATURATED | INEXACT
    flags[finite & ~beyond & changed] = INEXACT

    infinite = np.isinf(values)
    if form.infinity is None:
        bits[infinite] = sign[infinite] | form.largest
        flags[infinite] = SATURATED

    nan = np.isnan(values)
    bits[nan] = form.canonical_nan
    flags[nan] = INVALID
    return bits, flags


def disagreements(dtype, words: np.ndarray, limit=10):
    expected_bits, expected_flags = ml_reference(dtype, words)
    found = []
    for word, bits, flags in zip(words.tolist(), expected_bits.tolist(), expected_flags.tolist()):
        got = narrow_fp8(dtype, word)
        if got != (bits, flags):
            found.append(f"{word:#010x}: reference {got[0]:#04x}/{got[1]:04b}, "
                         f"ml-dtypes {bits:#04x}/{flags:04b}")
            if len(found) == limit:
                break
    return found


# ------------------------------------------------------------------------------
# Case sets
# ------------------------------------------------------------------------------


def dense_words(dtype) -> np.ndarray:
    """Every FP32 binade from below the smallest subnormal to above the largest
    finite, with the top eight fraction bits in every pattern and the rest
    below, at and above the rounding bit."""
    form = FP8_FORMATS[dtype]
    top_exponent = (1 << form.exponent_bits) - 1 - form.bias
    leading = np.arange(form.minimum_exponent - form.fraction_bits - 4, top_exponent + 4)
    high = np.arange(256, dtype=np.uint32) << 15
    low = np.array([0, 1, 0x3FFF, 0x4000, 0x4001, 0x7FFF], dtype=np.uint32)
    biased = (leading + 127).astype(np.uint32) << 23
    words = biased[:, None, None] | high[None, :, None] | low[None, None, :]
    return with_signs(words.ravel())


def tie_words(dtype) -> np.ndarray:
    """Every code, every midpoint between neighboring codes and the step past the
    largest, each with its FP32 neighbors."""
    values = code_values(dtype)
    midpoints = (values[:-1] + values[1:]) / 2
    assert (midpoints.astype(np.float32).astype(np.float64) == midpoints).all()
    return with_signs(neighbors(np.concatenate([values[:-1], midpoints])))


def saturation_words(dtype) -> np.ndarray:
    """The largest finite value, the rounding threshold to it and their neighbors."""
    values = code_values(dtype)
    largest, step = values[-2], values[-1] - values[-2]
    points = [largest, largest + step / 2, largest + step, 2 * largest, 2.0 ** 127]
    return with_signs(neighbors(points))


def subnormal_words(dtype) -> np.ndarray:
    """The binades from below the smallest subnormal to the smallest normal on a
    grid of eleven fraction bits, and FP32 subnormals."""
    form = FP8_FORMATS[dtype]
    leading = np.arange(form.minimum_exponent - form.fraction_bits - 4, form.minimum_exponent + 1)
    high = np.arange(1 << 11, dtype=np.uint32) << 12
    low = np.array([0, 1, 0x7FF, 0x800, 0x801, 0xFFF], dtype=np.uint32)
    biased = (leading + 127).astype(np.uint32) << 23
    normal = biased[:, None, None] | high[None, :, None] | low[None, None, :]
    subnormal = np.arange(0, 1 << 23, 1 << 13, dtype=np.uint32) | np.uint32(1)
    return with_signs(np.concatenate([normal.ravel(), subnormal]))


def random_words(dtype, generator) -> np.ndarray:
    """Uniform 32-bit words, and words with an exponent near the format's range."""
    form = FP8_FORMATS[dtype]
    top_exponent = (1 << form.exponent_bits) - 1 - form.bias
    uniform = generator.integers(0, 1 << 32, RANDOM_WORDS, dtype=np.uint64).astype(np.uint32)
    exponent = generator.integers(form.minimum_exponent - form.fraction_bits - 3, top_exponent + 3,
                                  RANDOM_WORDS) + 127
    fraction = generator.integers(0, 1 << 23, RANDOM_WORDS)
    sign = generator.integers(0, 2, RANDOM_WORDS)
    near = (sign << 31 | exponent << 23 | fraction).astype(np.uint32)
    return np.concatenate([uniform, near])


# ------------------------------------------------------------------------------
# Specification
# ------------------------------------------------------------------------------


def f32(value) -> int:
    return int(words_of([value])[0])


def value_of(dtype, bits) -> Fraction:
    units, power = fp8_value(dtype, bits)
    return Fraction(units) * Fraction(2) ** power


def test_largest_and_smallest_values():
    assert value_of(DType.E4M3, 0x7E) == 448 and value_of(DType.E5M2, 0x7B) == 57344
    assert value_of(DType.E4M3, 0xFE) == -448 and value_of(DType.E5M2, 0xFB) == -57344
    assert value_of(DType.E4M3, 0x01) == Fraction(1, 2 ** 9)
    assert value_of(DType.E5M2, 0x01) == Fraction(1, 2 ** 16)
    assert value_of(DType.E4M3, 0x08) == Fraction(1, 2 ** 6)
    assert value_of(DType.E5M2, 0x04) == Fraction(1, 2 ** 14)
    assert fp8_value(DType.E4M3, 0x7F) is None
    assert fp8_value(DType.E5M2, 0x7C) is None


@pytest.mark.parametrize("dtype, value, bits, flags", [
    (DType.E4M3, 448.0,        0x7E, 0),
    (DType.E4M3, -464.0,       0xFE, INEXACT),
    (DType.E4M3, 465.0,        0x7E, SATURATED | INEXACT),
    (DType.E4M3, -1.0e6,       0xFE, SATURATED | INEXACT),
    (DType.E4M3, np.inf,       0x7E, SATURATED),
    (DType.E4M3, -np.inf,      0xFE, SATURATED),
    (DType.E4M3, 1.0,          0x38, 0),
    (DType.E4M3, 1.0625,       0x38, INEXACT),
    (DType.E4M3, 1.1875,       0x3A, INEXACT),
    (DType.E4M3, 2.0 ** -9,    0x01, 0),
    (DType.E4M3, 2.0 ** -10,   0x00, INEXACT),
    (DType.E4M3, -3 * 2.0 ** -10, 0x82, INEXACT),
    (DType.E4M3, 7 * 2.0 ** -9, 0x07, 0),
    (DType.E4M3, 15 * 2.0 ** -10, 0x08, INEXACT),
    (DType.E5M2, 57344.0,      0x7B, 0),
    (DType.E5M2, 61439.0,      0x7B, INEXACT),
    (DType.E5M2, -61440.0,     0xFB, SATURATED | INEXACT),
    (DType.E5M2, np.inf,       0x7C, 0),
    (DType.E5M2, -np.inf,      0xFC, 0),
    (DType.E5M2, 1.125,        0x3C, INEXACT),
    (DType.E5M2, 2.0 ** -16,   0x01, 0),
    (DType.E5M2, 2.0 ** -17,   0x00, INEXACT),
    (DType.E5M2, -0.0,         0x80, 0),
])
def test_specification_edges(dtype, value, bits, flags):
    assert narrow_fp8(dtype, f32(value)) == (bits, flags)


@pytest.mark.parametrize("dtype", FP8_TYPES, ids=["e4m3", "e5m2"])
@pytest.mark.parametrize("word", [0x7FC0_0000, 0xFFC0_0000, 0x7F80_0001, 0xFFBF_FFFF])
def test_nan_is_canonical(dtype, word):
    assert narrow_fp8(dtype, word) == (FP8_FORMATS[dtype].canonical_nan, INVALID)


@pytest.mark.parametrize("dtype", FP8_TYPES, ids=["e4m3", "e5m2"])
def test_nearest_even_by_exact_arithmetic(dtype):
    """Each finite result is a nearest code, the even one on a tie, or saturates past the rounding threshold."""
    values = code_values(dtype)
    threshold = Fraction(values[-2]) + (Fraction(values[-1]) - Fraction(values[-2])) / 2
    generator = np.random.default_rng(SEED)
    words = np.concatenate([tie_words(dtype), saturation_words(dtype),
                            random_words(dtype, generator)[-20_000:]])
    for word in words.tolist():
        if (word >> 23) & 0xFF == 0xFF:
            continue
        exact = Fraction(float(np.array([word], np.uint32).view(np.float32)[0]))
        bits, flags = narrow_fp8(dtype, word)
        if abs(exact) > threshold or (abs(exact) == threshold and FP8_FORMATS[dtype].largest & 1):
            assert (bits & 0x7F, flags) == (FP8_FORMATS[dtype].largest, SATURATED | INEXACT), hex(word)
            continue
        result = value_of(dtype, bits)
        assert bool(flags & INEXACT) == (result != exact) and flags & ~INEXACT == 0, hex(word)
        magnitude = bits & 0x7F
        for other in (magnitude - 1, magnitude + 1):
            if 0 <= other <= FP8_FORMATS[dtype].largest:
                candidate = value_of(dtype, other | (bits & 0x80))
                distance, other_distance = abs(result - exact), abs(candidate - exact)
                assert distance < other_distance or (distance == other_distance and magnitude % 2 == 0), \
                    hex(word)


# ------------------------------------------------------------------------------
# Cross-check with ml-dtypes
# ------------------------------------------------------------------------------


@pytest.mark.parametrize("dtype", FP8_TYPES, ids=["e4m3", "e5m2"])
@pytest.mark.parametrize("cases", ["dense", "ties", "saturation", "subnormal", "special"])
def test_matches_ml_dtypes(dtype, cases):
    words = {
        "dense":      dense_words,
        "ties":       tie_words,
        "saturation": saturation_words,
        "subnormal":  subnormal_words,
        "special":    lambda _: np.array(SPECIAL_WORDS, dtype=np.uint32),
    }[cases](dtype)
    assert len(words) > 0
    found = disagreements(dtype, words)
    assert not found, "\n".join(found)


@pytest.mark.parametrize("dtype", FP8_TYPES, ids=["e4m3", "e5m2"])
def test_matches_ml_dtypes_random(dtype):
    generator = np.random.default_rng(SEED + int(dtype))
    found = disagreements(dtype, random_words(dtype, generator))
    assert not found, "\n".join(found)
