# ==============================================================================
# test_formats.py : narrow element types at the top level
# ==============================================================================

import cocotb
import numpy as np

from env import GroupTraffic, Inr, mask_of, run_groups
from env.data import exact_values, extreme_values, random_values, values_for
from model import NUMPY_TYPE, DType, Flag, Operator, narrow
from model.numeric import LARGEST_FINITE

NARROW_TYPES = ("bf16", "fp16", "e4m3", "e5m2")

# Counts around the first-beat and bank-beat boundaries of 2-byte and 1-byte payloads
COUNTS = [1, 31, 48, 49, 96, 97, 300, 1024]

BITS = {DType.BF16: np.uint16, DType.FP16: np.uint16, DType.E4M3: np.uint8, DType.E5M2: np.uint8}


async def started(dut, **options) -> Inr:
    inr = Inr(dut)
    await inr.start(**options)
    return inr


def spread_children(first: int, count: int = 3) -> list:
    """One child per slice, at different offsets within each slice."""
    return [slice_index * 16 + (first + 5 * slice_index) % 16 for slice_index in range(count)]


def typed(values, dtype) -> np.ndarray:
    return np.asarray(values, dtype=np.float64).astype(NUMPY_TYPE[dtype])


def from_bits(bits, dtype) -> np.ndarray:
    return np.asarray(bits, dtype=BITS[dtype]).view(NUMPY_TYPE[dtype])


def wide_values(rng, dtype, operator, exact: bool, count: int) -> np.ndarray:
    """FP32 values in the range of a narrow type, most of them not representable in it."""
    if operator == Operator.SUM and exact:
        return exact_values(rng, DType.FP32, count)
    narrow_values = extreme_values(rng, dtype, count) if operator != Operator.SUM else random_values(rng, dtype, count)
    return (narrow_values.astype(np.float32) * np.float32(1 + 2.0 ** -12)).astype(np.float32)


def contribution_data(rng, dtype, operator, exact, seqs, counts, ports) -> dict:
    """Payloads in the group's type, with one child a step sending FP32 instead."""
    data = {}
    for index, seq in enumerate(seqs):
        count = counts[index % len(counts)]
        data[seq] = {}
        for position, port in enumerate(ports):
            if dtype in (DType.INT32, DType.FP32):
                values = values_for(rng, dtype, operator, count, exact)
            elif position == index % len(ports):
                values = wide_values(rng, dtype, operator, exact, count)
            else:
                values = values_for(rng, dtype, operator, count, exact)
            data[seq][port] = values
    return data


# ------------------------------------------------------------------------------
# Reductions in every narrow type
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_narrow_types(dut):
    """BF16, FP16, E4M3 and E5M2 sum, min and max at the root and below it, and INT32."""
    inr = await started(dut)
    inr.set_gaps(0.8)
    inr.set_backpressure(0.9)
    rng = inr.np_rng
    cases = [(dtype, op, exact) for dtype in NARROW_TYPES
             for op, exact in (("sum", True), ("sum", False), ("min", True), ("max", True))]
    cases += [("int32", "sum", True), ("int32", "max", True)]
    traffics = []
    gid = 300
    seqs = range(4)
    for index, (dtype, op, exact) in enumerate(cases):
        for root in (True, False):
            ports = spread_children(gid % 16)
            await inr.group_create(gid=gid, children=mask_of(ports), parent_port=62, root=root, dtype=dtype,
                                   op=op, quota=4, rank=4)
            config = inr.config_of(gid)
            counts = COUNTS[index % len(COUNTS):] + COUNTS[:index % len(COUNTS)]
            data = contribution_data(rng, config.dtype, config.operator, exact, seqs, counts, ports)
            traffics.append(GroupTraffic(inr, gid, seqs, counts, spread=30, parent_delay=20, data=data))
            gid += 1
    await run_groups(traffics)
    await inr.finish()


# ------------------------------------------------------------------------------
# Format edges
# ------------------------------------------------------------------------------


def edge_cases():
    """Per group: type, and the lane values of two contributions (None keeps the group's type)."""
    infinity = np.inf
    return [
        # FP8 sums beyond the largest finite value saturate, and 464 and 456 round down to 448
        ("e4m3", [448, -448, 300, 1, 240, 448, -2],
                 [448, -448, 200, 1, 224, 8, -0.015625]),
        # E5M2 ties at 61,440 round beyond the range
        ("e5m2", [57344, -57344, 30720, 4096, 0.5, -24576],
                 [57344, -57344, 30720, 57344, 0.25, -40960]),
        # Infinity narrows to 448 in E4M3 and stays infinite in E5M2
        ("e4m3", [infinity, -infinity, 1.0], [1.0, 1.0, 1.0]),
        ("e5m2", [infinity, -infinity, 1.0], [1.0, 1.0, 1.0]),
        # NaN narrows to the canonical NaN
        ("e4m3", [np.nan, 2.0], [1.0, 1.0]),
        ("e5m2", [np.nan, 2.0], [1.0, 1.0]),
        ("bf16", [np.nan, 2.0], [1.0, 1.0]),
        ("fp16", [np.nan, 2.0], [1.0, 1.0]),
        # FP16 and BF16 sums beyond their range become infinite
        ("fp16", [65504, -65504, 65504, 65504, 1.0], [65504, -65504, 16, 15, 2.0]),
        ("bf16", [1.7e38, -1.7e38, 1.0], [1.7e38, -1.7e38, 1.0]),
        # Subnormal results
        ("fp16", [2.0 ** -24, -2.0 ** -24, 2.0 ** -15], [2.0 ** -25, -2.0 ** -24, 2.0 ** -16]),
        ("e4m3", [2.0 ** -9, -2.0 ** -9, 2.0 ** -7], [2.0 ** -10, -2.0 ** -9, 2.0 ** -8]),
    ]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_narrow_edges(dut):
    """Saturation, overflow, infinity, NaN and subnormals at the root, with the result flags."""
    inr = await started(dut)
    gid = 400
    for dtype_name, first, second in edge_cases():
        ports = spread_children(gid % 16, 2)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype_name, quota=2)
        dtype = inr.config_of(gid).dtype

        # Lanes that the narrow type can hold go in that type, the others in FP32
        repeat = 7
        payloads = []
        for values in (first, second):
            wide = np.tile(np.asarray(values, np.float32), repeat)
            narrowed = typed(wide, dtype).astype(np.float32)
            fits = np.array_equal(narrowed, wide, equal_nan=True) and not np.isnan(wide).any()
            payloads.append(typed(wide, dtype) if fits else wide)
        for port, payload in zip(ports, payloads):
            await inr.contribute(port=port, gid=gid, seq=0, data=payload)
        multicast = await inr.wait_multicast(gid, 0)

        # FP32 sum narrowed by the rules, without the model
        total = (payloads[0].astype(np.float32) + payloads[1].astype(np.float32)).astype(np.float32)
        bits, flags = narrow(total, dtype)
        seen = np.frombuffer(multicast.payload, BITS[dtype])
        assert list(seen) == list(bits), f"{dtype.name} edges: {seen[:8]} expected {bits[:8]}"
        assert multicast.header.flags == flags, \
            f"{dtype.name} edges: flags {multicast.header.flags:#x}, expected {flags:#x}"
        inr.log.info("%s edges: flags %#x", dtype.name, flags)
        gid += 1
    await inr.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_narrow_partials_below_root(dut):
    """Below the root the partial goes up in FP32, and the parent's saturated RESULT comes down as sent."""
    inr = await started(dut)
    gid = 450
    pairs = (("e4m3", 448.0, 448.0), ("e5m2", 57344.0, 57344.0), ("fp16", 65504.0, 65504.0),
             ("bf16", LARGEST_FINITE[DType.BF16], 2.0 ** 119))
    for dtype_name, first, second in pairs:
        ports = spread_children(gid % 16, 2)
        await inr.group_create(gid=gid, children=mask_of(ports), parent_port=61, root=False, dtype=dtype_name,
                               quota=2, rank=9)
        dtype = inr.config_of(gid).dtype
        payloads = [typed(np.tile([value, -value, 1.0, 0.5], 30), dtype) for value in (first, second)]
        for port, payload in zip(ports, payloads):
            await inr.contribute(port=port, gid=gid, seq=0, data=payload)
        partial = await inr.expect_up(gid, 0)
        assert partial.dtype == np.float32, f"{dtype.name} partial sent as {partial.dtype}"
        want = (payloads[0].astype(np.float32) + payloads[1].astype(np.float32)).astype(np.float32)
        assert np.array_equal(partial, want), f"{dtype.name} partial {partial[:4]}, expected {want[:4]}"

        # The parent narrows, and its flags come down unchanged
        result, flags = narrow(partial, dtype)
        await inr.parent_result(gid, 0, from_bits(result, dtype), flags=flags)
        multicast = await inr.wait_multicast(gid, 0)
        assert multicast.header.flags == flags
        assert bytes(multicast.payload) == from_bits(result, dtype).tobytes()
        gid += 1
    await inr.finish()


# ------------------------------------------------------------------------------
# RESULT multicast below the root
# ------------------------------------------------------------------------------


def result_patterns(rng, dtype, count: int) -> np.ndarray:
    """Every FP8 code but the NaNs, or edge and random codes of a 16-bit type."""
    if dtype in (DType.E4M3, DType.E5M2):
        codes = np.arange(256, dtype=np.uint8)
    else:
        edges = [0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x0400, 0x007F, 0x0080, 0x7F7F, 0xFF7F,
                 0x7BFF, 0xFBFF, 0x7C00, 0xFC00, 0x7F80, 0xFF80]
        codes = np.concatenate([np.array(edges, np.uint16), rng.integers(0, 1 << 16, count, dtype=np.uint16)])
    values = codes.view(NUMPY_TYPE[dtype])
    codes = codes[~np.isnan(values.astype(np.float32))]
    return np.resize(codes, count)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_narrow_result_multicast(dut):
    """A RESULT in a narrow type is multicast and replayed with its bits and flags unchanged."""
    inr = await started(dut)
    rng = inr.np_rng
    gid = 500
    for dtype_name in NARROW_TYPES:
        for flags in (0, Flag.SATURATED | Flag.INEXACT):
            ports = spread_children(gid % 16, 2)
            await inr.group_create(gid=gid, children=mask_of(ports), parent_port=60, root=False,
                                   dtype=dtype_name, quota=2, rank=7)
            dtype = inr.config_of(gid).dtype
            count = 256 if dtype in (DType.E4M3, DType.E5M2) else 1024
            for port in ports:
                await inr.contribute(port=port, gid=gid, seq=0, data=exact_values(rng, dtype, count))
            await inr.expect_up(gid, 0)
            codes = result_patterns(rng, dtype, count)
            await inr.parent_result(gid, 0, codes.view(NUMPY_TYPE[dtype]), flags=int(flags))
            multicast = await inr.wait_multicast(gid, 0)
            assert bytes(multicast.payload) == codes.tobytes(), f"{dtype.name} RESULT bits changed"
            assert multicast.header.flags == flags

            # A duplicate after the multicast gets the same bits
            await inr.cycles(64)
            transfer = await inr.contribute(port=ports[0], gid=gid, seq=0, data=exact_values(rng, dtype, count))
            assert transfer.outcome.action == "replay"
            replay = await inr.wait_replay(gid, 0, ports[0])
            assert bytes(replay.payload) == codes.tobytes(), f"{dtype.name} replay bits changed"
            assert replay.header.flags == flags, f"{dtype.name} replay flags {replay.header.flags:#x}"
            gid += 1
    await inr.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_wide_result_narrowed(dut):
    """A RESULT in FP32 for a narrow group is narrowed for its multicast and keeps the RESULT's flags."""
    inr = await started(dut)
    rng = inr.np_rng
    gid = 520
    for dtype_name in NARROW_TYPES:
        ports = spread_children(gid % 16, 2)
        await inr.group_create(gid=gid, children=mask_of(ports), parent_port=59, root=False, dtype=dtype_name,
                               quota=2, rank=5)
        dtype = inr.config_of(gid).dtype
        for port in ports:
            await inr.contribute(port=port, gid=gid, seq=0, data=exact_values(rng, dtype, 200))
        await inr.expect_up(gid, 0)
        values = random_values(rng, DType.FP32, 200)
        values[:4] = [np.nan, 1.0e38, -1.0e38, 0.0]
        await inr.parent_result(gid, 0, values, flags=Flag.INEXACT, dtype=DType.FP32)
        multicast = await inr.wait_multicast(gid, 0)
        bits, _ = narrow(values, dtype)
        assert list(np.frombuffer(multicast.payload, BITS[dtype])) == list(bits)
        assert multicast.header.flags == Flag.INEXACT, \
            f"{dtype.name}: flags {multicast.header.flags:#x}, expected the RESULT's {int(Flag.INEXACT):#x}"
        gid += 1
    await inr.finish()
