# ==============================================================================
# test_flags.py : exception flags of downward results
# ==============================================================================

import cocotb
import numpy as np

from env import Inr, mask_of, slice_of
from env.memory import data_bit, flip_top
from model import NUMPY_TYPE, Direction, DType, FaultKind, Flag, Operator, Reduction, widen
from test_ecc import MERGE_CYCLES, opening_slot

NARROW_TYPES  = (DType.BF16, DType.FP16, DType.E4M3, DType.E5M2)
SEND_CONTEXTS = 8
LANES         = 32
BANKS         = 4

# Cycles for a one-beat packet to cross the engine
TRANSIT = 200

# Mantissa bits stored in each narrow type
MANTISSA = {DType.BF16: 7, DType.FP16: 10, DType.E4M3: 3, DType.E5M2: 2}

# Lanes past the largest finite value, as (FP32 child, narrow child)
BEYOND = {
    DType.BF16: (2.0 ** 127 + 2.0 ** 112, 255 * 2.0 ** 119),
    DType.FP16: (60000.0, 8192.0),
    DType.E4M3: (448.0, 64.0),
    DType.E5M2: (57344.0, 8192.0),
}

RANGE_FLAG = {
    DType.BF16: Flag.OVERFLOW,
    DType.FP16: Flag.OVERFLOW,
    DType.E4M3: Flag.SATURATED,
    DType.E5M2: Flag.SATURATED,
}


def source(dtype, kind):
    """Lane values (FP32 child, narrow child) whose sum raises one kind of flag."""
    if kind == "inexact":
        return 1.0, 2.0 ** -(MANTISSA[dtype] + 2)
    if kind == "range":
        return BEYOND[dtype]
    return np.nan, 1.0


def kind_flags(dtype, kind) -> int:
    if kind == "inexact":
        return Flag.INEXACT
    if kind == "range":
        return RANGE_FLAG[dtype] | Flag.INEXACT
    return Flag.INVALID


# ------------------------------------------------------------------------------
# Stimulus and checks
# ------------------------------------------------------------------------------


async def started(dut) -> Inr:
    inr = Inr(dut, watchdog=4_000_000)
    await inr.start()
    return inr


def payloads(rng, dtype, count, marks, length=None):
    """An FP32 payload and one in the narrow type, with flag sources at (beat, lane, kind).

    Other lanes hold quarters whose sums every narrow type holds exactly.
    length pads both past count with lanes that would raise every flag.
    """
    length = count if length is None else length
    wide = (rng.integers(-4, 5, length) / 4.0).astype(np.float32)
    narrow = (rng.integers(-4, 5, length) / 4.0).astype(np.float32)
    for beat, lane, kind in marks:
        index = beat * LANES + lane
        wide[index], narrow[index] = source(dtype, kind)
    for index in range(count, length):
        kind = ("range", "invalid", "inexact")[index % 3]
        wide[index], narrow[index] = source(dtype, kind)
        wide[index] *= -1 if index % 2 else 1
    return wide, narrow.astype(NUMPY_TYPE[dtype])


def reduce(dtype, count, wide, narrow, operator=Operator.SUM):
    """The reference model's root result of the two payloads within count."""
    inputs = [wide[:count], widen(narrow[:count].tobytes(), dtype, count)]
    return Reduction(operator, dtype, inputs).final()


def expected_result(dtype, count, wide, narrow, operator=Operator.SUM):
    final = reduce(dtype, count, wide, narrow, operator)
    assert final.all_exact and final.free_flags == 0, "stimulus leaves a flag to the merge order"
    return final


def check_multicast(packet, final, what: str):
    size = np.dtype(NUMPY_TYPE[final.dtype]).itemsize
    seen = np.frombuffer(packet.payload, {1: np.uint8, 2: np.uint16}[size])
    assert not packet.discard, f"{what}: discard flag set"
    assert packet.header.flags == final.flags, \
        f"{what}: flags {packet.header.flags:#x}, expected {final.flags:#x}"
    wrong = np.flatnonzero(seen.astype(np.uint32) != final.bits)
    assert not len(wrong), f"{what}: element {wrong[0]} is {seen[wrong[0]]:#x}, expected {final.bits[wrong[0]]:#x}"


def spread_marks(rng, kinds, shift: int) -> list:
    """One beat per kind, at beats of different residues mod 4 so that each sits in its own bank."""
    return [(BANKS * int(rng.integers(0, 8)) + (position + shift) % BANKS, int(rng.integers(0, LANES)), kind)
            for position, kind in enumerate(kinds)]


class Filler:
    """A retained FP32 result whose replays, stalled at the egress, hold every send context."""

    def __init__(self, inr: Inr, gid: int):
        self.inr = inr
        self.gid = gid
        self.ports = [16 * slice_index + offset for slice_index in range(4) for offset in (14, 15)]
        self.data = {port: np.full(8, port, np.float32) for port in self.ports}
        assert len(self.ports) == SEND_CONTEXTS

    async def create(self):
        await self.inr.group_create(gid=self.gid, children=mask_of(self.ports), root=True, quota=1)
        for port in self.ports:
            await self.inr.contribute(port=port, gid=self.gid, seq=0, data=self.data[port])
        await self.inr.wait_multicast(self.gid, 0)
        await self.inr.cycles(TRANSIT)

    async def occupy(self):
        self.inr.hold_egress()
        for port in self.ports:
            transfer = await self.inr.contribute(port=port, gid=self.gid, seq=0, data=self.data[port])
            assert transfer.outcome.action == "replay", transfer.outcome
        await self.inr.cycles(TRANSIT)


def release_after(inr: Inr, transfer, offset: int):
    """Raise TREADY offset cycles after the first beat of transfer is taken."""
    def hook(cycle):
        if transfer.start_cycle is not None and cycle >= transfer.start_cycle + offset:
            inr.hold_egress(False)
            inr.cycle_hooks.remove(hook)
    inr.cycle_hooks.append(hook)


async def flagged_root(inr: Inr, filler: Filler, gid: int, seq: int, ports, dtype, marks, mode: str,
                       offset: int = 0, count: int = 1024, narrow_last: bool = True):
    """One root operation of two children whose multicast is bound as mode says.

    free: a send context is free at completion. waiting: every context is held
    until all beats are final. crossing: the contexts are freed offset cycles
    after the first beat of the completing contribution.
    """
    rng = inr.np_rng
    wide, narrow = payloads(rng, dtype, count, marks)
    final = expected_result(dtype, count, wide, narrow)
    want = 0
    for _, _, kind in marks:
        want |= kind_flags(dtype, kind)
    assert final.flags == want, f"stimulus gives flags {final.flags:#x}, meant {want:#x}"

    order = [(ports[0], wide), (ports[1], narrow)]
    if not narrow_last:
        order.reverse()
    if mode != "free":
        await filler.occupy()
    await inr.contribute(port=order[0][0], gid=gid, seq=seq, data=order[0][1])
    await inr.cycles(MERGE_CYCLES)
    last = inr.queue(slice_of(order[1][0]), inr.contribution_frame(order[1][0], gid, seq, order[1][1]))
    if mode == "crossing":
        release_after(inr, last, offset)
    await inr.wait_transfer(last)
    assert last.outcome.action == "complete", last.outcome
    if mode == "waiting":
        await inr.cycles(MERGE_CYCLES + 4 * LANES)
        inr.hold_egress(False)
    multicast = await inr.wait_multicast(gid, seq)
    what = f"{dtype.name} seq {seq} {mode} {offset} marks {marks}"
    check_multicast(multicast, final, what)
    inr.log.info("%s: flags %#x, multicast %d cycles after the last first beat", what, final.flags,
                 multicast.start_cycle - last.start_cycle)
    await inr.cycles(TRANSIT)
    return multicast, final, {ports[0]: wide, ports[1]: narrow}


def type_ports(index: int) -> list:
    """Two children on different slices, clear of the filler's ports."""
    return [16 * (index % 4) + index % 8, 16 * ((index + 2) % 4) + 8 + index % 6]


# ------------------------------------------------------------------------------
# Root multicast bound before and after its beats are final
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_flags_bound_at_completion(dut):
    """Root multicasts in every narrow type, bound at completion or from the pending queue after every beat."""
    inr = await started(dut)
    rng = inr.np_rng
    filler = Filler(inr, 900)
    await filler.create()
    every = ("inexact", "range", "invalid")
    for index, dtype in enumerate(NARROW_TYPES):
        gid = 910 + index
        ports = type_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype, quota=8)
        plan = [
            ("free", spread_marks(rng, every, 0)),
            ("free", [(0, 0, "range")]),
            ("free", [(31, 31, "inexact")]),
            ("free", []),
            ("waiting", spread_marks(rng, every, 1)),
            ("waiting", [(0, 5, "invalid")]),
            ("waiting", [(31, 0, "range")]),
            ("waiting", [(17, 9, "inexact")]),
        ]
        for seq, (mode, marks) in enumerate(plan):
            await flagged_root(inr, filler, gid, seq, ports, dtype, marks, mode, narrow_last=seq % 2 == 0)
    await inr.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_flags_bound_during_merge(dut):
    """Root multicasts whose send context frees while the completing contribution is being merged."""
    inr = await started(dut)
    rng = inr.np_rng
    filler = Filler(inr, 901)
    await filler.create()
    offsets = [0, 8, 16, 24, 32, 40, 48, 56, 64, 80]
    for index, dtype in enumerate(NARROW_TYPES):
        gid = 920 + index
        ports = type_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype, quota=8)
        for seq, offset in enumerate(offsets):
            # A lone flagged beat early, late or in the middle, or one flag per bank
            choice = seq % 4
            if choice == 0:
                marks = [(int(rng.integers(0, 4)), int(rng.integers(0, LANES)), "range")]
            elif choice == 1:
                marks = [(31 - int(rng.integers(0, 4)), int(rng.integers(0, LANES)), "inexact")]
            elif choice == 2:
                marks = [(int(rng.integers(8, 24)), int(rng.integers(0, LANES)), "invalid")]
            else:
                marks = spread_marks(rng, ("inexact", "range", "invalid"), seq)
            await flagged_root(inr, filler, gid, seq, ports, dtype, marks, "crossing", offset,
                               narrow_last=seq % 2 == 1)
    await inr.finish()


# ------------------------------------------------------------------------------
# Replays repeat the multicast's flags
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_flags_replayed(dut):
    """Duplicates to a retained narrow result get replays with the multicast's flags and bits."""
    inr = await started(dut)
    rng = inr.np_rng
    filler = Filler(inr, 902)
    await filler.create()
    for index, dtype in enumerate(NARROW_TYPES):
        gid = 930 + index
        ports = type_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype, quota=8)
        plan = [("free", [(5, 3, "range")]), ("waiting", [(30, 1, "inexact")]),
                ("free", spread_marks(rng, ("inexact", "range", "invalid"), 2)), ("waiting", [])]
        for seq, (mode, marks) in enumerate(plan):
            multicast, final, data = await flagged_root(inr, filler, gid, seq, ports, dtype, marks, mode)
            for port in ports:
                transfer = await inr.contribute(port=port, gid=gid, seq=seq, data=data[port])
                assert transfer.outcome.action == "replay", transfer.outcome
                replay = await inr.wait_replay(gid, seq, port)
                assert replay.header.flags == multicast.header.flags, \
                    f"{dtype.name} seq {seq}: replay flags {replay.header.flags:#x}, " \
                    f"multicast {multicast.header.flags:#x}"
                check_multicast(replay, final, f"{dtype.name} seq {seq} replay to {port}")
    await inr.finish()


# ------------------------------------------------------------------------------
# FP8 saturation
# ------------------------------------------------------------------------------


def saturation_cases():
    """Per operation: type, then lane values of the FP32 child and the narrow child, and the flags."""
    saturated = Flag.SATURATED | Flag.INEXACT
    return [
        (DType.E4M3, [448.0, -448.0, 1.0], [64.0, -64.0, 0.5], saturated),
        (DType.E4M3, [np.inf, -np.inf, 1.0], [1.0, 1.0, 0.25], Flag.SATURATED),
        (DType.E4M3, [np.inf, 448.0, 2.0], [1.0, 64.0, 0.25], saturated),
        (DType.E4M3, [416.0, -416.0, 1.0], [48.0, -48.0, 0.5], Flag.INEXACT),
        (DType.E4M3, [417.0, -1.0], [48.0, 0.0], saturated),
        (DType.E5M2, [57344.0, -57344.0, 1.0], [8192.0, -8192.0, 0.5], saturated),
        (DType.E5M2, [np.inf, -np.inf, 1.0], [1.0, 1.0, 0.25], 0),
    ]


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_flags_fp8_saturation(dut):
    """E4M3 and E5M2 sums past the range saturate with saturated and inexact, and E4M3 infinity gives 448."""
    inr = await started(dut)
    for index, (dtype, first, second, flags) in enumerate(saturation_cases()):
        gid = 940 + index
        ports = type_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype, quota=2)
        repeat = 40
        wide = np.tile(np.asarray(first, np.float32), repeat)
        narrow = np.tile(np.asarray(second, np.float32), repeat).astype(NUMPY_TYPE[dtype])
        final = expected_result(dtype, len(wide), wide, narrow)
        assert final.flags == flags, f"case {index}: model flags {final.flags:#x}, meant {int(flags):#x}"
        await inr.contribute(port=ports[0], gid=gid, seq=0, data=wide)
        await inr.contribute(port=ports[1], gid=gid, seq=0, data=narrow)
        multicast = await inr.wait_multicast(gid, 0)
        check_multicast(multicast, final, f"{dtype.name} case {index}")
        if dtype == DType.E4M3 and flags == Flag.SATURATED:
            assert list(final.bits[:2]) == [0x7E, 0xFE], "E4M3 infinities not narrowed to 448"
        await inr.cycles(TRANSIT)
        transfer = await inr.contribute(port=ports[1], gid=gid, seq=0, data=narrow)
        assert transfer.outcome.action == "replay", transfer.outcome
        replay = await inr.wait_replay(gid, 0, ports[1])
        check_multicast(replay, final, f"{dtype.name} case {index} replay")
    await inr.finish()


# ------------------------------------------------------------------------------
# Memory error in a flagged beat
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_flags_poisoned_beat(dut):
    """A double-bit error in the beat that raised the flags discards its replay, which keeps the multicast's flags."""
    inr = await started(dut)
    rng = inr.np_rng
    for index, dtype in enumerate(NARROW_TYPES):
        gid = 950 + index
        ports = type_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype, quota=2)
        beat, lane = 3 + 9 * index, int(rng.integers(0, LANES))
        wide, narrow = payloads(rng, dtype, 1024, [(beat, lane, "range")])
        final = expected_result(dtype, 1024, wide, narrow)
        slot = await opening_slot(inr, ports[0], gid, 0, wide)
        await inr.contribute(port=ports[1], gid=gid, seq=0, data=narrow)
        multicast = await inr.wait_multicast(gid, 0)
        check_multicast(multicast, final, f"{dtype.name} multicast")
        await inr.cycles(TRANSIT)

        # Two bits of the flagged lane, which one code cannot correct
        flip_top(dut, slot, beat, data_bit(lane, 2), data_bit(lane, 29))
        inr.model.poison_input(gid, 0)
        transfer = await inr.contribute(port=ports[0], gid=gid, seq=0, data=wide)
        assert transfer.outcome.action == "replay", transfer.outcome
        replay = await inr.wait_replay(gid, 0, ports[0])
        assert replay.discard, f"{dtype.name}: replay of a poisoned beat without the discard flag"
        assert replay.header.flags == multicast.header.flags, \
            f"{dtype.name}: discarded replay flags {replay.header.flags:#x}, multicast {multicast.header.flags:#x}"
        inr.model.memory_error(gid, 0)
        await inr.cycles(MERGE_CYCLES)

        # Later duplicates get ABORT
        for port, values in ((ports[0], wide), (ports[1], narrow)):
            transfer = await inr.contribute(port=port, gid=gid, seq=0, data=values)
            assert transfer.outcome.fault == FaultKind.POISONED_RETAIN, transfer.outcome
            await inr.wait_abort(gid, 0, Direction.DOWN, port=port)
        await inr.check_faults()
    await inr.finish()


# ------------------------------------------------------------------------------
# Lanes past the element count
# ------------------------------------------------------------------------------


def past_count_cases():
    """Per operation: type, operator, element count, flagged lanes within the count."""
    return [
        (DType.BF16, Operator.SUM, 45, []),
        (DType.BF16, Operator.SUM, 1000, [(31, 2, "inexact")]),
        (DType.FP16, Operator.SUM, 77, []),
        (DType.FP16, Operator.SUM, 33, [(1, 0, "range")]),
        (DType.E4M3, Operator.SUM, 100, []),
        (DType.E4M3, Operator.SUM, 65, [(2, 0, "inexact")]),
        (DType.E5M2, Operator.SUM, 129, []),
        (DType.E5M2, Operator.SUM, 250, [(7, 20, "range")]),
        (DType.E4M3, Operator.MIN, 40, []),
        (DType.E4M3, Operator.MAX, 40, []),
        (DType.FP16, Operator.MIN, 50, []),
        (DType.BF16, Operator.MAX, 20, []),
    ]


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_flags_past_count(dut):
    """Counts that end inside a beat, whose bytes past the count would raise flags that the result must not carry."""
    inr = await started(dut)
    rng = inr.np_rng
    names = {Operator.SUM: "sum", Operator.MIN: "min", Operator.MAX: "max"}
    for index, (dtype, operator, count, marks) in enumerate(past_count_cases()):
        gid = 960 + index
        ports = type_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype, op=names[operator],
                               quota=2)
        assert count % LANES, f"count {count} ends on a beat boundary"
        length = (count // LANES + 1) * LANES + 40
        wide, narrow = payloads(rng, dtype, count, marks, length)
        final = expected_result(dtype, count, wide, narrow, operator)
        want = 0
        for _, _, kind in marks:
            want |= kind_flags(dtype, kind)
        assert final.flags == want, f"case {index}: model flags {final.flags:#x}, meant {want:#x}"
        everything = reduce(dtype, length, wide, narrow, operator)
        assert everything.flags & ~want, f"case {index}: lanes past the count would raise no flag"

        # Both contributions run past the count, so each counts as overlength
        for port, values in ((ports[0], wide), (ports[1], narrow)):
            frame = inr.contribution_frame(port, gid, 0, values, count=count)
            transfer = await inr.send(slice_of(port), frame)
            assert transfer.outcome.action in ("accepted", "complete"), transfer.outcome
        multicast = await inr.wait_multicast(gid, 0)
        check_multicast(multicast, final, f"{dtype.name} {names[operator]} count {count}")
        await inr.cycles(TRANSIT)
    await inr.finish()
