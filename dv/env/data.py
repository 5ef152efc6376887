# ==============================================================================
# data.py : contribution payloads for the tests
# ==============================================================================

import numpy as np

from model import DType
from model.numeric import LARGEST_FINITE, NUMPY_TYPE


def exact_values(rng, dtype, count: int) -> np.ndarray:
    """Values whose sums over up to 64 children are exact in FP32."""
    if dtype == DType.INT32:
        return rng.integers(-2 ** 31, 2 ** 31, count, dtype=np.int64).astype(np.int32)
    if dtype in (DType.E4M3, DType.E5M2):
        # Small multiples of 1/8 are exact in both FP8 formats
        values = rng.integers(-15, 16, count) / 8.0
    elif dtype == DType.FP32:
        values = rng.integers(-2 ** 11, 2 ** 11, count) / 16.0
    else:
        values = rng.integers(-255, 256, count) / 4.0
    return values.astype(NUMPY_TYPE[dtype])


def random_values(rng, dtype, count: int) -> np.ndarray:
    """Normal values of mixed magnitude, so sums round."""
    if dtype == DType.INT32:
        return rng.integers(-2 ** 31, 2 ** 31, count, dtype=np.int64).astype(np.int32)
    span = {DType.FP32: 20, DType.BF16: 20, DType.FP16: 6, DType.E4M3: 3, DType.E5M2: 6}[dtype]
    values = rng.standard_normal(count) * np.exp2(rng.integers(-span, span + 1, count))
    limit = LARGEST_FINITE[dtype] / 64
    values = np.clip(values, -limit, limit)
    return values.astype(NUMPY_TYPE[dtype])


def extreme_values(rng, dtype, count: int) -> np.ndarray:
    """Values for min and max, with signed zeros and repeats."""
    values = random_values(rng, dtype, count)
    picks = rng.random(count)
    if dtype == DType.INT32:
        values[picks < 0.1] = 0
        values[(picks >= 0.1) & (picks < 0.15)] = np.iinfo(np.int32).min
        values[(picks >= 0.15) & (picks < 0.2)] = np.iinfo(np.int32).max
        return values
    values[picks < 0.1] = 0.0
    values[(picks >= 0.1) & (picks < 0.2)] = -0.0
    return values


def values_for(rng, dtype, operator, count: int, exact: bool) -> np.ndarray:
    if operator != 0:
        return extreme_values(rng, dtype, count)
    if exact:
        return exact_values(rng, dtype, count)
    return random_values(rng, dtype, count)
