# ==============================================================================
# test_narrow_flags.py : narrowing flags by lane, word and merge timing
# ==============================================================================

import cocotb
import numpy as np

from env import Inr, mask_of, packet_filter, slice_of
from model import ELEMENT_BYTES, NUMPY_TYPE, Direction, DType, Flag, Opcode, Operator, Reduction, widen
from model.numeric import BITS_TYPE, LARGEST_FINITE, narrow, narrow_lanes
from test_ecc import MERGE_CYCLES
from test_flags import Filler, release_after

NARROW_TYPES = (DType.BF16, DType.FP16, DType.E4M3, DType.E5M2)
LANES        = 32
SLICES       = 4
PARENT       = 62

# Cycles after a multicast's last beat before a duplicate can only be replayed
SETTLE       = 64

# A value of each narrow type too small to change 2^16 in FP32
TINY = {DType.BF16: 2.0 ** -30, DType.FP16: 2.0 ** -24, DType.E4M3: 2.0 ** -9, DType.E5M2: 2.0 ** -16}

# Fraction bits of each narrow type
MANTISSA = {DType.BF16: 7, DType.FP16: 10, DType.E4M3: 3, DType.E5M2: 2}

# Two values of the narrow type whose FP32 sum is finite and past its range
RANGE_PAIR = {
    DType.BF16: (LARGEST_FINITE[DType.BF16], 1.5 * 2.0 ** 119),
    DType.FP16: (65504.0, 16.0),
    DType.E4M3: (256.0, 256.0),
    DType.E5M2: (32768.0, 32768.0),
}

# An FP32 value past the narrow range, and an exact sum that it can reach
RANGE_DECOY = {
    DType.BF16: ((2.0 - 2.0 ** -10) * 2.0 ** 127, 2.0 ** 120),
    DType.FP16: (2.0 ** 17, 1.0),
    DType.E4M3: (896.0, 1.0),
    DType.E5M2: (2.0 ** 17, 1.0),
}


# ------------------------------------------------------------------------------
# Lane values
# ------------------------------------------------------------------------------


def range_flag(dtype) -> int:
    return Flag.SATURATED if dtype in (DType.E4M3, DType.E5M2) else Flag.OVERFLOW


def kinds_of(dtype) -> tuple:
    # Only E4M3 turns an infinity into a finite value
    if dtype == DType.E4M3:
        return ("inexact", "range", "invalid", "infinity")
    return ("inexact", "range", "invalid")


def kind_flags(dtype, kind) -> int:
    return {
        "inexact":  Flag.INEXACT,
        "range":    range_flag(dtype) | Flag.INEXACT,
        "invalid":  Flag.INVALID,
        "infinity": Flag.SATURATED,
    }[kind]


def lane_pair(dtype, kind) -> tuple:
    """Values (FP32 child, other child) whose sum raises one kind of narrowing flag.

    The second value is exact in the narrow type, and neither raises a flag
    alone unless the kind is invalid or infinity.
    """
    if kind == "inexact":
        return 1.0, 2.0 ** -(MANTISSA[dtype] + 2)
    if kind == "range":
        return RANGE_PAIR[dtype]
    if kind == "invalid":
        return np.nan, 1.0
    if kind == "infinity":
        return np.inf, 1.0
    raise ValueError(kind)


def decoy_pair(dtype, kind) -> tuple:
    """FP32 values that each raise a narrowing flag alone, with an exact sum that raises none."""
    if kind == "inexact":
        step = 2.0 ** -(MANTISSA[dtype] + 2)
        return 1.0 + step, 1.0 - step
    beyond, total = RANGE_DECOY[dtype]
    return beyond, total - beyond


def quarters(rng, length: int) -> np.ndarray:
    """Quarters whose sums every narrow type holds exactly."""
    return (rng.integers(-4, 5, length) / 4.0).astype(np.float32)


def marked_rows(rng, dtype, length: int, marks) -> tuple:
    first, second = quarters(rng, length), quarters(rng, length)
    for word, lane, kind in marks:
        index = word * LANES + lane
        first[index], second[index] = lane_pair(dtype, kind)
    return first, second


def typed(values, dtype) -> np.ndarray:
    cast = np.asarray(values, np.float32).astype(NUMPY_TYPE[dtype])
    assert np.array_equal(cast.astype(np.float32), values, equal_nan=True), \
        f"stimulus not exact in {dtype.name}"
    return cast


def wire_type(dtype, values) -> DType:
    if values.dtype == np.float32:
        return DType.FP32
    if values.dtype == np.int32:
        return DType.INT32
    return dtype


def final_of(dtype, payloads, count: int, operator=Operator.SUM):
    """The reference model's root result of the first count elements of each payload."""
    inputs = [widen(values.tobytes(), wire_type(dtype, values), count) for values in payloads]
    final = Reduction(operator, dtype, inputs).final()

    # Two rows round once in either order, so their sum is known even where it is not exact
    assert final.all_exact or len(payloads) == 2, "stimulus leaves the result to the merge order"
    assert final.free_flags == 0, "stimulus leaves the flags to the merge order"
    return final


def planned(final, want: int, what: str):
    assert final.flags == want, f"{what}: model gives flags {final.flags:#x}, stimulus meant {want:#x}"


def lone_flags(values, dtype) -> np.ndarray:
    return narrow_lanes(np.asarray(values, np.float32), dtype)[1]


# ------------------------------------------------------------------------------
# Stimulus and checks
# ------------------------------------------------------------------------------


async def started(dut) -> Inr:
    inr = Inr(dut, watchdog=4_000_000)
    await inr.start()
    return inr


def check_down(packet, final, what: str, flags=None):
    """Header flags and elements of a downward packet."""
    flags = final.flags if flags is None else flags
    size = ELEMENT_BYTES[final.dtype]
    seen = np.frombuffer(packet.payload, BITS_TYPE[size]).astype(np.uint32)
    assert not packet.discard, f"{what}: discard flag set"
    assert packet.header.flags == flags, f"{what}: flags {packet.header.flags:#x}, expected {flags:#x}"
    assert len(seen) == final.count, f"{what}: {len(seen)} elements, expected {final.count}"
    wrong = np.flatnonzero(seen != final.bits)
    assert not len(wrong), \
        f"{what}: element {wrong[0]} is {seen[wrong[0]]:#x}, expected {final.bits[wrong[0]]:#x}"


async def root_operation(inr: Inr, gid: int, seq: int, ports, payloads, last: int = 1):
    """Two contributions, the one at index last completing, and the multicast."""
    first = 1 - last
    await inr.contribute(port=ports[first], gid=gid, seq=seq, data=payloads[first])
    transfer = await inr.contribute(port=ports[last], gid=gid, seq=seq, data=payloads[last])
    assert transfer.outcome.action == "complete", transfer.outcome
    return await inr.wait_multicast(gid, seq)


async def replayed(inr: Inr, gid: int, seq: int, port: int, data, number: int = 0, count=None):
    """Send a duplicate and return the replay it gets, the number-th to that port."""
    count = len(data) if count is None else count
    transfer = await inr.contribute(port=port, gid=gid, seq=seq, data=data, count=count)
    assert transfer.outcome.action == "replay", transfer.outcome
    return await nth_packet(inr, Opcode.RESULT, gid, seq, number, port=port)


async def nth_packet(inr: Inr, opcode, gid: int, seq: int, number: int, port=None, timeout: int = 20_000):
    match = packet_filter(opcode, gid, seq, port=port)
    start = inr.cycle
    while True:
        found = [packet for packet in inr.arrivals.get((opcode, gid, seq), []) if match(packet)]
        if len(found) > number:
            return found[number]
        assert inr.cycle - start < timeout, f"{opcode.name} {number} of group {gid} seq {seq} never came"
        await inr.cycles(8)


def spread_ports(index: int) -> list:
    """Two children on different slices."""
    return [16 * (index % SLICES) + 3 + index % 5, 16 * ((index + 1) % SLICES) + 9 + index % 4]


# ------------------------------------------------------------------------------
# One flagged lane at every position
# ------------------------------------------------------------------------------


async def lane_sweep(inr: Inr, dtype, gid: int, ports: list):
    rng = inr.np_rng
    kinds = kinds_of(dtype)
    for lane in range(LANES):
        words = 2 + lane % 3
        for on_last in (False, True):
            seq = 2 * lane + on_last
            word = words - 1 if on_last else (lane // 3) % (words - 1)
            kind = kinds[(lane + on_last) % len(kinds)]
            first, second = marked_rows(rng, dtype, words * LANES, [(word, lane, kind)])
            payloads = [first, typed(second, dtype)]
            final = final_of(dtype, payloads, words * LANES)
            what = f"{dtype.name} seq {seq} word {word} of {words} lane {lane} {kind}"
            planned(final, kind_flags(dtype, kind), what)
            multicast = await root_operation(inr, gid, seq, ports, payloads, last=(lane // 2 + on_last) % 2)
            check_down(multicast, final, what)

            if on_last and lane % 4 == 0:
                await inr.cycles(SETTLE)
                replay = await replayed(inr, gid, seq, ports[1], payloads[1])
                check_down(replay, final, f"{what} replay")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_flag_each_lane(dut):
    """One lane raises a flag, at every lane of a non-last and of the last word, in every narrow type."""
    inr = await started(dut)
    tasks = []
    for index, dtype in enumerate(NARROW_TYPES):
        gid = 600 + index
        ports = [16 * index + 3, 16 * ((index + 1) % SLICES) + 9]
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype.name.lower(), quota=8)
        tasks.append(cocotb.start_soon(lane_sweep(inr, dtype, gid, ports)))
    for task in tasks:
        await task
    await inr.finish()


# ------------------------------------------------------------------------------
# Ragged tails
# ------------------------------------------------------------------------------


def tail_kinds(dtype) -> tuple:
    if dtype == DType.FP32:
        return ("cancel", "overflow", "round")
    return kinds_of(dtype)


def tail_pair(dtype, kind) -> tuple:
    """Lane values (FP32 child, other child), with the FP32 ALU cases of an FP32 group."""
    if kind == "cancel":
        return np.inf, -np.inf
    if kind == "overflow":
        return 1.5 * 2.0 ** 127, 1.5 * 2.0 ** 127
    if kind == "round":
        return 1.0, 2.0 ** -30
    return lane_pair(dtype, kind)


def tail_flags(dtype, kind) -> int:
    if kind == "cancel":
        return Flag.INVALID
    if kind == "overflow":
        return Flag.OVERFLOW | Flag.INEXACT
    if kind == "round":
        return Flag.INEXACT
    return kind_flags(dtype, kind)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_flag_ragged_tail(dut):
    """Counts that end inside a word or on its edge, with flag sources in every lane past the count."""
    inr = await started(dut)
    rng = inr.np_rng
    cases = [(dtype, Operator.SUM, (1, 2, 7, 16, 17, 30, 31, 0)) for dtype in NARROW_TYPES + (DType.FP32,)]
    cases += [(dtype, operator, (1, 16, 31, 0)) for dtype, operator in
              ((DType.E4M3, Operator.MIN), (DType.E4M3, Operator.MAX), (DType.BF16, Operator.MAX),
               (DType.FP16, Operator.MIN), (DType.E5M2, Operator.MAX))]
    for index, (dtype, operator, ends) in enumerate(cases):
        gid = 620 + index
        ports = spread_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype.name.lower(),
                               op=operator.name.lower(), quota=8)

        # Min and max pass one value on, so only a NaN surely raises a flag
        kinds = tail_kinds(dtype) if operator == Operator.SUM else ("invalid",)
        seq = 0
        for position, end in enumerate(ends):
            for inside in (False, True) if operator == Operator.SUM else (False,):
                words = 1 + (position + inside) % 4
                count = (words - 1) * LANES + (end or LANES)
                last_lane = count - 1 - (words - 1) * LANES

                # Every lane of the last word past the count, and one more word, would raise a flag
                length = words * LANES + LANES
                first, second = quarters(rng, length), quarters(rng, length)
                for element in range(count, length):
                    first[element], second[element] = tail_pair(dtype, kinds[element % len(kinds)])
                want = 0
                if inside:
                    kind = kinds[(position + 1) % len(kinds)]
                    first[count - 1], second[count - 1] = tail_pair(dtype, kind)
                    want = tail_flags(dtype, kind)
                narrow_child = second if dtype == DType.FP32 else typed(second, dtype)
                payloads = [first, narrow_child]
                final = final_of(dtype, payloads, count, operator)
                what = f"{dtype.name} {operator.name} count {count} last lane {last_lane} inside {int(inside)}"
                planned(final, want, what)
                everything = final_of(dtype, payloads, length, operator)
                assert everything.flags & ~want, f"{what}: lanes past the count would raise no flag"

                # Both payloads run past the count, so both count as overlength
                for order, port in enumerate(ports if seq % 2 else ports[::-1]):
                    values = payloads[ports.index(port)]
                    frame = inr.contribution_frame(port, gid, seq, values, count=count)
                    transfer = await inr.send(slice_of(port), frame)
                    assert transfer.outcome.action == ("complete" if order else "accepted"), transfer.outcome
                multicast = await inr.wait_multicast(gid, seq)
                check_down(multicast, final, what)
                seq += 1
    await inr.finish()


# ------------------------------------------------------------------------------
# Groups completing in consecutive cycles in one bank
# ------------------------------------------------------------------------------


PATTERNS = ("none", "inexact", "range", "invalid")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_flag_neighbour_groups(dut):
    """Four groups of different types complete the same word in the same bank in consecutive cycles."""
    inr = await started(dut)
    rng = inr.np_rng
    gids = [640 + index for index in range(SLICES)]
    completing = {gid: 16 * index + 1 for index, gid in enumerate(gids)}
    opening = {gid: 16 * ((index + 1) % SLICES) + 2 for index, gid in enumerate(gids)}
    for index, gid in enumerate(gids):
        await inr.group_create(gid=gid, children=mask_of([completing[gid], opening[gid]]), root=True,
                               dtype=NARROW_TYPES[index].name.lower(), quota=8)

    for trial in range(24):
        words = (1, 4, 8, 2)[trial % 4]
        word, lane = int(rng.integers(0, words)), int(rng.integers(0, LANES))
        offsets = [0] * SLICES if trial % 2 == 0 else [int(value) for value in rng.permutation(SLICES)]
        finals, frames, what = {}, [], {}
        for index, gid in enumerate(gids):
            dtype = NARROW_TYPES[index]
            pattern = PATTERNS[(index + trial) % len(PATTERNS)]
            marks = [] if pattern == "none" else [(word, lane, pattern)]
            first, second = marked_rows(rng, dtype, words * LANES, marks)
            opener = typed(second, dtype)
            finals[gid] = final_of(dtype, [first, opener], words * LANES)
            what[gid] = f"trial {trial} {dtype.name} word {word} of {words} lane {lane} {pattern}"
            planned(finals[gid], 0 if pattern == "none" else kind_flags(dtype, pattern), what[gid])

            # Every completing contribution is FP32, so the words of all four keep in step
            await inr.contribute(port=opening[gid], gid=gid, seq=trial, data=opener)
            frames.append((offsets[index], slice_of(completing[gid]),
                           inr.contribution_frame(completing[gid], gid, trial, first)))
        await inr.cycles(MERGE_CYCLES)
        transfers = await inr.send_apart(frames, f"trial {trial}")
        for transfer in transfers:
            assert transfer.outcome.action == "complete", transfer.outcome
        for gid in gids:
            multicast = await inr.wait_multicast(gid, trial)
            check_down(multicast, finals[gid], what[gid])
    await inr.finish()


# ------------------------------------------------------------------------------
# Two merges of one word in consecutive cycles
# ------------------------------------------------------------------------------


def same_cycle_plan(dtype, trial: int, words: int, lane: int, word: int):
    """Per trial: wire type of both children, decoy lanes, target lanes and the flags of the result."""
    every = [(index // LANES, index % LANES) for index in range(words * LANES)]
    choice = trial % 3
    if choice == 0:
        # Every lane raises a flag after one merge and none after both
        kinds = ("inexact", "range")
        decoys = [(mark_word, mark_lane, kinds[mark_lane // 5 % 2]) for mark_word, mark_lane in every]
        return "fp32", decoys, [], 0
    if choice == 1:
        kind = ("inexact", "range")[trial // 3 % 2]
        return "narrow", [], [(word, lane, kind)], kind_flags(dtype, kind)

    # One lane raised by the second merge, among lanes that the first merge would take out of range
    decoys = [(mark_word, mark_lane, "range") for mark_word, mark_lane in every
              if (mark_word, mark_lane) != (word, lane)]
    return "fp32", decoys, [(word, lane, "inexact")], Flag.INEXACT


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_flag_same_cycle_merge(dut):
    """Both children's beats of every word arrive in the same cycle, so the second merge takes the forward path."""
    inr = await started(dut)
    rng = inr.np_rng
    for index, dtype in enumerate(NARROW_TYPES):
        gid = 660 + index
        ports = [16 * index + 4, 16 * ((index + 2) % SLICES) + 5]
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype.name.lower(), quota=8)
        for trial in range(12):
            words = (1, 2, 4, 8, 32)[trial % 5]
            lane, word = (7 * trial + 3 * index) % LANES, trial % words
            wire, decoys, targets, want = same_cycle_plan(dtype, trial, words, lane, word)
            first, second = marked_rows(rng, dtype, words * LANES, targets)
            for mark_word, mark_lane, kind in decoys:
                where = mark_word * LANES + mark_lane
                first[where], second[where] = decoy_pair(dtype, kind)
            if decoys:
                alone = (lone_flags(first, dtype) != 0) & (lone_flags(second, dtype) != 0)
                where = [mark_word * LANES + mark_lane for mark_word, mark_lane, _ in decoys]
                assert alone[where].all(), f"{dtype.name} trial {trial}: a decoy lane raises no flag alone"
            payloads = [first, second] if wire == "fp32" else [typed(first, dtype), typed(second, dtype)]
            final = final_of(dtype, payloads, words * LANES)
            what = f"{dtype.name} trial {trial} {wire} word {word} of {words} lane {lane}"
            planned(final, want, what)

            frames = [(0, slice_of(port), inr.contribution_frame(port, gid, trial, values))
                      for port, values in zip(ports, payloads)]
            transfers = await inr.send_apart(frames, what)
            actions = sorted(transfer.outcome.action for transfer in transfers)
            assert actions == ["accepted", "complete"], actions
            multicast = await inr.wait_multicast(gid, trial)
            check_down(multicast, final, what)
    await inr.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_flag_same_cycle_late_bind(dut):
    """Same-cycle merges whose multicast binds from the pending queue while the words become final."""
    inr = await started(dut)
    rng = inr.np_rng
    filler = Filler(inr, 905)
    await filler.create()
    offsets = (0, 6, 12, 18, 24, 30, 36, 44)
    for index, dtype in enumerate(NARROW_TYPES):
        gid = 740 + index
        ports = [16 * index + 6, 16 * ((index + 2) % SLICES) + 7]
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype.name.lower(), quota=8)
        for trial, offset in enumerate(offsets):
            words = 8
            word = int(rng.integers(0, words)) if trial % 2 else words - 1
            kind = ("inexact", "range", "invalid")[trial % 3]
            first, second = marked_rows(rng, dtype, words * LANES, [(word, int(rng.integers(0, LANES)), kind)])
            payloads = [typed(first, dtype), typed(second, dtype)]
            final = final_of(dtype, payloads, words * LANES)
            what = f"{dtype.name} trial {trial} offset {offset} word {word} {kind}"
            planned(final, kind_flags(dtype, kind), what)

            # Every send context is held until offset cycles after the first beats
            await filler.occupy()
            transfers = [inr.queue(slice_of(port), inr.contribution_frame(port, gid, trial, values))
                         for port, values in zip(ports, payloads)]
            release_after(inr, transfers[0], offset)
            for transfer in transfers:
                await inr.wait_transfer(transfer)
            assert transfers[0].start_cycle == transfers[1].start_cycle, f"{what}: first beats apart"
            multicast = await inr.wait_multicast(gid, trial)
            check_down(multicast, final, what)
            inr.log.info("%s: multicast %d cycles after the first beats", what,
                         multicast.start_cycle - transfers[0].start_cycle)
            await inr.cycles(MERGE_CYCLES)
    await inr.finish()


# ------------------------------------------------------------------------------
# Replays, resends and the parent's RESULT
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_flag_replay_resend(dut):
    """Replays read back from the pending queue repeat the multicast, and resends and RESULTs keep their flags."""
    inr = await started(dut)
    rng = inr.np_rng
    results = (0, Flag.INEXACT, Flag.SATURATED | Flag.INEXACT, Flag.OVERFLOW | Flag.INVALID)
    for index, dtype in enumerate(NARROW_TYPES):
        kinds = kinds_of(dtype)

        # Root replays read back while waiting for a context
        gid = 680 + index
        ports = spread_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype.name.lower(), quota=8)
        for seq in range(3):
            words = (32, 3, 1)[seq]
            marks = [(words - 1, (5 * seq + 11 * index) % LANES, kinds[(seq + index) % len(kinds)])]
            if seq == 0:
                marks.append((7, 0, kinds[(seq + index + 1) % len(kinds)]))
            first, second = marked_rows(rng, dtype, words * LANES, marks)
            payloads = [first, typed(second, dtype)]
            final = final_of(dtype, payloads, words * LANES)
            multicast = await root_operation(inr, gid, seq, ports, payloads, last=seq % 2)
            check_down(multicast, final, f"{dtype.name} seq {seq} multicast")
            await inr.cycles(SETTLE)
            inr.hold_egress()
            for port, values in zip(ports, payloads):
                transfer = await inr.contribute(port=port, gid=gid, seq=seq, data=values)
                assert transfer.outcome.action == "replay", transfer.outcome
            await inr.cycles(MERGE_CYCLES)
            inr.hold_egress(False)
            for port in ports:
                replay = await nth_packet(inr, Opcode.RESULT, gid, seq, 0, port=port)
                check_down(replay, final, f"{dtype.name} seq {seq} replay to {port}")

        # Below the root the partial and its resends carry no flags, and the RESULT's flags come down
        gid = 690 + index
        ports = spread_ports(index + 2)
        await inr.group_create(gid=gid, children=mask_of(ports), parent_port=PARENT, root=False,
                               dtype=dtype.name.lower(), quota=8, rank=index + 1)
        for seq, flags in enumerate(results):
            words = 1 + 3 * seq
            marks = [(word, (3 * word + seq) % LANES, kinds[(word + seq) % len(kinds)]) for word in range(words)]
            first, second = marked_rows(rng, dtype, words * LANES, marks)

            # An FP32 sum that rounds, so the partial's words carry an ALU flag in the slot
            first[(seq + 16) % LANES], second[(seq + 16) % LANES] = 2.0 ** 16, TINY[dtype]
            payloads = [first, typed(second, dtype)]
            await inr.contribute(port=ports[0], gid=gid, seq=seq, data=payloads[0])
            await inr.contribute(port=ports[1], gid=gid, seq=seq, data=payloads[1])
            partial = await nth_packet(inr, Opcode.CONTRIBUTION, gid, seq, 0)
            assert partial.header.flags == 0, f"{dtype.name} seq {seq}: partial flags {partial.header.flags:#x}"
            assert Reduction(Operator.SUM, dtype, [first, second.astype(np.float32)]).final().flags, \
                f"{dtype.name} seq {seq}: the partial would raise no flag if narrowed"
            await inr.cycles(SETTLE)

            # One resend with the egress free, one that waits for a context
            request = inr.control_frame(Opcode.RETX_REQUEST, gid, seq, 0, Direction.DOWN)
            for number, held in ((1, False), (2, True)):
                if held:
                    inr.hold_egress()
                transfer = await inr.send(slice_of(PARENT), request)
                assert transfer.outcome.action == "resend", transfer.outcome
                if held:
                    await inr.cycles(MERGE_CYCLES)
                    inr.hold_egress(False)
                resend = await nth_packet(inr, Opcode.CONTRIBUTION, gid, seq, number)
                assert not resend.discard, f"{dtype.name} seq {seq}: resend {number} discarded"
                assert resend.header.flags == 0, f"{dtype.name} seq {seq}: resend flags {resend.header.flags:#x}"
                assert resend.payload == partial.payload, f"{dtype.name} seq {seq}: resend {number} differs"
                await inr.cycles(SETTLE)

            # An FP32 RESULT whose narrowing would raise flags of its own
            values = np.asarray(np.frombuffer(partial.payload, np.float32), np.float32)
            bits, _ = narrow(values, dtype)
            await inr.parent_result(gid, seq, values, flags=int(flags), dtype=DType.FP32)
            multicast = await inr.wait_multicast(gid, seq)
            stored = Reduction(Operator.SUM, dtype, [values]).final()
            assert list(stored.bits) == list(bits)
            check_down(multicast, stored, f"{dtype.name} seq {seq} result multicast", flags=int(flags))
            await inr.cycles(SETTLE)
            replay = await replayed(inr, gid, seq, ports[seq % 2], payloads[seq % 2])
            check_down(replay, stored, f"{dtype.name} seq {seq} result replay", flags=int(flags))
    await inr.finish()


# ------------------------------------------------------------------------------
# FP32 and INT32 groups
# ------------------------------------------------------------------------------


def wide_rows(rng, dtype, words: int, rounding: str | None):
    """Two rows whose exact sums would raise every narrowing flag, and at most one ALU flag source."""
    length = words * LANES
    if dtype == DType.INT32:
        first = rng.integers(-2 ** 31, 2 ** 31, length, dtype=np.int64).astype(np.int32)
        second = rng.integers(-2 ** 31, 2 ** 31, length, dtype=np.int64).astype(np.int32)
        first[0], second[0] = 2 ** 31 - 1, 1
        return first, second
    bait = [
        (1.0, 2.0 ** -12),
        (40000.0, 40000.0),
        (LARGEST_FINITE[DType.BF16], 1.5 * 2.0 ** 119),
        (np.nan, 1.0),
        (np.inf, 1.0),
        (-np.inf, 448.0),
        (2.0 ** -20, 2.0 ** -21),
    ]
    first, second = quarters(rng, length), quarters(rng, length)
    for index in range(length):
        first[index], second[index] = bait[index % len(bait)]
    if rounding is not None:
        where = int(rng.integers(0, length))
        first[where], second[where] = tail_pair(dtype, rounding)
    return first, second


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_flag_wide_types(dut):
    """FP32 and INT32 results carry no narrowing flag, at the root, in replays and below the root."""
    inr = await started(dut)
    rng = inr.np_rng
    for index, dtype in enumerate((DType.FP32, DType.INT32)):
        gid = 700 + index
        ports = spread_ports(index)
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype=dtype.name.lower(), quota=8)
        plans = [(1, None), (4, None), (32, None)]
        if dtype == DType.FP32:
            plans += [(2, "round"), (3, "overflow")]
        for seq, (words, rounding) in enumerate(plans):
            payloads = wide_rows(rng, dtype, words, rounding)
            final = final_of(dtype, payloads, words * LANES)
            if dtype == DType.FP32:
                for narrow_type in NARROW_TYPES:
                    assert narrow(final.bits.view(np.float32), narrow_type)[1], "no narrowing flag to leave out"
            want = tail_flags(dtype, rounding) if rounding else 0
            what = f"{dtype.name} seq {seq} words {words} {rounding}"
            planned(final, want, what)
            multicast = await root_operation(inr, gid, seq, ports, payloads, last=seq % 2)
            check_down(multicast, final, what)
            await inr.cycles(SETTLE)
            replay = await replayed(inr, gid, seq, ports[0], payloads[0])
            check_down(replay, final, f"{what} replay")

        # Below the root
        gid = 710 + index
        ports = spread_ports(index + 2)
        await inr.group_create(gid=gid, children=mask_of(ports), parent_port=PARENT, root=False,
                               dtype=dtype.name.lower(), quota=8, rank=20 + index)
        for seq, flags in enumerate((0, Flag.INEXACT | Flag.OVERFLOW)):
            payloads = wide_rows(rng, dtype, 2, None)
            for port, values in zip(ports, payloads):
                await inr.contribute(port=port, gid=gid, seq=seq, data=values)
            partial = await nth_packet(inr, Opcode.CONTRIBUTION, gid, seq, 0)
            assert partial.header.flags == 0, f"{dtype.name} seq {seq}: partial flags {partial.header.flags:#x}"
            values = np.frombuffer(partial.payload, NUMPY_TYPE[dtype]).copy()
            await inr.parent_result(gid, seq, values, flags=int(flags))
            multicast = await inr.wait_multicast(gid, seq)
            stored = Reduction(Operator.SUM, dtype, [values]).final()
            check_down(multicast, stored, f"{dtype.name} seq {seq} result multicast", flags=int(flags))
            await inr.cycles(SETTLE)
            replay = await replayed(inr, gid, seq, ports[1], payloads[1])
            check_down(replay, stored, f"{dtype.name} seq {seq} result replay", flags=int(flags))
    await inr.finish()


# ------------------------------------------------------------------------------
# Random operations
# ------------------------------------------------------------------------------


class RandomGroup:
    """One group's operations with random counts, flag sources, tails, wire types and order."""

    def __init__(self, inr: Inr, gid: int, dtype, ports: list, root: bool = True):
        self.inr = inr
        self.gid = gid
        self.dtype = dtype
        self.ports = ports
        self.root = root
        self.operations = 0

    async def create(self):
        await self.inr.group_create(gid=self.gid, children=mask_of(self.ports), parent_port=PARENT, root=self.root,
                                    dtype=self.dtype.name.lower(), quota=8, rank=self.gid % 64)

    def kinds(self) -> tuple:
        # A third child leaves a rounded FP32 sum to the merge order
        if self.dtype == DType.FP32 and len(self.ports) > 2:
            return ("cancel",)
        return tail_kinds(self.dtype)

    def rows(self, rng, count: int, length: int):
        """Payload rows in FP32 or INT32 and the flags that the marked lanes raise."""
        if self.dtype == DType.INT32:
            return [rng.integers(-2 ** 31, 2 ** 31, length, dtype=np.int64).astype(np.int32)
                    for _ in self.ports], 0
        # A third child cancels the second, so every sum stays a quarter within [-2, 2]
        rows = [quarters(rng, length), quarters(rng, length)]
        rows += [-rows[1] for _ in self.ports[2:]]
        want = 0
        lanes = rng.choice(count, size=min(count, int(rng.integers(0, 4))), replace=False)
        for index in lanes:
            kind = self.kinds()[int(rng.integers(0, len(self.kinds())))]
            rows[0][index], rows[1][index] = tail_pair(self.dtype, kind)
            for row in rows[2:]:
                row[index] = 0.0
            want |= tail_flags(self.dtype, kind)
        for index in range(count, length):
            kind = self.kinds()[int(rng.integers(0, len(self.kinds())))]
            rows[0][index], rows[1][index] = tail_pair(self.dtype, kind)
        return rows, want

    def wire(self, rng, rows: list) -> list:
        if self.dtype in (DType.FP32, DType.INT32):
            return rows
        return [row if position == 0 or rng.random() < 0.3 else typed(row, self.dtype)
                for position, row in enumerate(rows)]

    async def operation(self, seq: int):
        inr, rng = self.inr, self.inr.np_rng
        count = int(rng.integers(1, 129)) if rng.random() < 0.6 else int(rng.integers(129, 1025))
        length = count + (int(rng.integers(1, 64)) if rng.random() < 0.3 else 0)
        rows, want = self.rows(rng, count, length)
        payloads = self.wire(rng, rows)
        what = f"{self.dtype.name} group {self.gid} seq {seq} count {count} length {length}"
        final = final_of(self.dtype, payloads, count)
        planned(final, want, what)

        # Children in random order, queued together or one after the other
        order = [int(position) for position in rng.permutation(len(self.ports))]
        together = rng.random() < 0.5
        transfers = []
        for position in order:
            frame = inr.contribution_frame(self.ports[position], self.gid, seq, payloads[position], count=count)
            transfers.append(inr.queue(slice_of(self.ports[position]), frame))
            if not together:
                await inr.wait_transfer(transfers[-1])
        for transfer in transfers:
            await inr.wait_transfer(transfer)
        assert sorted(transfer.outcome.action for transfer in transfers).count("complete") == 1, \
            [transfer.outcome for transfer in transfers]

        if self.root:
            multicast = await inr.wait_multicast(self.gid, seq)
            check_down(multicast, final, what)
            if rng.random() < 0.3:
                await inr.cycles(SETTLE)
                replay = await replayed(inr, self.gid, seq, self.ports[0], payloads[0], count=count)
                check_down(replay, final, f"{what} replay")
            return

        partial = await nth_packet(inr, Opcode.CONTRIBUTION, self.gid, seq, 0)
        assert partial.header.flags == 0, f"{what}: partial flags {partial.header.flags:#x}"
        flags = int(rng.integers(0, 16))
        values = np.frombuffer(partial.payload, np.float32).copy()
        await inr.parent_result(self.gid, seq, values, flags=flags, dtype=DType.FP32)
        multicast = await inr.wait_multicast(self.gid, seq)
        stored = Reduction(Operator.SUM, self.dtype, [values]).final()
        check_down(multicast, stored, f"{what} result multicast", flags=flags)

    async def run(self, operations: int):
        for seq in range(operations):
            await self.operation(seq)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_flag_random(dut):
    """Random operations in every type at once, with ingress gaps and egress backpressure."""
    inr = await started(dut)
    inr.set_gaps(0.7)
    inr.set_backpressure(0.8)
    rng = inr.np_rng
    types = NARROW_TYPES + (DType.FP32, DType.INT32)
    groups = []
    for index, dtype in enumerate(types):
        children = 2 + int(rng.integers(0, 2))
        slices = [int(value) for value in rng.permutation(SLICES)[:children]]
        ports = [16 * slice_index + int(rng.integers(0, 12)) for slice_index in slices]
        groups.append(RandomGroup(inr, 720 + index, dtype, ports))
    groups.append(RandomGroup(inr, 730, DType.E5M2, [13, 45], root=False))
    groups.append(RandomGroup(inr, 731, DType.BF16, [29, 61], root=False))
    for group in groups:
        await group.create()
    tasks = [cocotb.start_soon(group.run(24)) for group in groups]
    for task in tasks:
        await task
    await inr.finish()
