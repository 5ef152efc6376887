# ==============================================================================
# test_ecc.py : accumulator memory errors at the top level
# ==============================================================================

import cocotb

from env import Inr, mask_of, slice_of
from env.data import exact_values
from env.memory import check_bit, data_bit, flip_top, meta_bit, read_top
from model import SLOTS, Counter, Direction, DType, FaultKind, Opcode

# Cycles for a beat to go from the ingress through a merge into the RAM
MERGE_CYCLES = 120

# Pairs of bits that one (72,64) code cannot correct: two data bits of a lane
# pair, and two bits of the merge count in the metadata
DOUBLE_DATA  = (data_bit(4, 3), data_bit(5, 30))
DOUBLE_COUNT = (meta_bit("count", 0), meta_bit("count", 1))


async def started(dut) -> Inr:
    inr = Inr(dut)
    await inr.start()
    return inr


def snapshot(inr: Inr) -> list:
    return [read_top(inr.dut, slot, 0) for slot in range(SLOTS)]


async def opening_slot(inr: Inr, port: int, gid: int, seq: int, data) -> int:
    """Send the contribution that opens an operation, and find its slot by the word it writes."""
    before = snapshot(inr)
    transfer = await inr.contribute(port=port, gid=gid, seq=seq, data=data)
    assert transfer.outcome.action == "accepted", transfer.outcome
    await inr.cycles(MERGE_CYCLES)
    after = snapshot(inr)
    changed = [slot for slot in range(SLOTS) if before[slot] != after[slot]]
    assert len(changed) == 1, f"opening contribution of group {gid} seq {seq} changed slots {changed}"
    return changed[0]


async def pool_without_spare(inr: Inr, gid: int = 999):
    """A group that reserves every slot left, so that a slot not freed shows as a no-slot NACK."""
    await inr.group_create(gid=gid, children=mask_of([63]), root=True, quota=inr.model.unreserved())


# ------------------------------------------------------------------------------
# Single-bit errors
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ecc_single_bit(dut):
    """Single-bit errors in data, check and metadata bits are corrected, counted and leave the result exact."""
    inr = await started(dut)
    rng = inr.np_rng
    ports = [1, 17, 33]
    await inr.group_create(gid=700, children=mask_of(ports), root=True, quota=2)
    data = {port: exact_values(rng, DType.FP32, 256) for port in ports}
    slot = await opening_slot(inr, ports[0], 700, 0, data[ports[0]])

    # One flip in each word of the open slot, data and metadata in all four banks
    flips = {0: data_bit(9, 17), 1: check_bit(3, 5), 2: data_bit(20, 31), 3: check_bit(12, 0),
             4: meta_bit("count", 0), 5: meta_bit("check", 2), 6: meta_bit("flags", 1), 7: meta_bit("final")}
    for beat, bit in flips.items():
        flip_top(dut, slot, beat, bit)
    inr.model.counters[Counter.ECC_CORRECTED] += len(flips)
    for port in ports[1:]:
        await inr.contribute(port=port, gid=700, seq=0, data=data[port])
    await inr.wait_multicast(700, 0)

    # A flip in a retained word, found by the read-back of a replay
    await inr.cycles(64)
    flip_top(dut, slot, 6, data_bit(30, 0))
    inr.model.counters[Counter.ECC_CORRECTED] += 1
    transfer = await inr.contribute(port=ports[1], gid=700, seq=0, data=data[ports[1]])
    assert transfer.outcome.action == "replay"
    await inr.wait_replay(700, 0, ports[1])
    await inr.finish()


# ------------------------------------------------------------------------------
# Double-bit errors in open operations
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ecc_double_bit_open(dut):
    """Uncorrectable words in COLLECT and UPWAIT abort the operation at once and free its slot."""
    inr = await started(dut)
    rng = inr.np_rng
    ports = [2, 18, 34]
    await inr.group_create(gid=710, children=mask_of(ports), parent_port=62, root=False, quota=1, rank=3)
    await inr.group_create(gid=711, children=mask_of(ports[:2]), parent_port=61, root=False, quota=1, rank=4)
    await pool_without_spare(inr)

    # COLLECT, data bits and then the merge count
    for seq, bits in ((0, DOUBLE_DATA), (1, DOUBLE_COUNT)):
        data = {port: exact_values(rng, DType.FP32, 128) for port in ports}
        slot = await opening_slot(inr, ports[0], 710, seq, data[ports[0]])
        flip_top(dut, slot, 1, *bits)
        await inr.contribute(port=ports[1], gid=710, seq=seq, data=data[ports[1]])
        inr.model.memory_error(710, seq)
        await inr.wait_abort(710, seq, Direction.UP)
        await inr.wait_abort(710, seq, Direction.DOWN)
        await inr.check_faults()
        transfer = await inr.contribute(port=ports[2], gid=710, seq=seq, data=data[ports[2]])
        assert transfer.outcome.action == "abort_to_sender"

    # The freed slot takes the next operation instead of a no-slot NACK
    data = {port: exact_values(rng, DType.FP32, 128) for port in ports}
    for port in ports:
        transfer = await inr.contribute(port=port, gid=710, seq=2, data=data[port])
        assert transfer.outcome.action in ("accepted", "complete"), transfer.outcome
    partial = await inr.expect_up(710, 2)
    await inr.parent_result(710, 2, partial)
    await inr.wait_multicast(710, 2)

    # UPWAIT, found by the read-back of an upward resend
    data = {port: exact_values(rng, DType.FP32, 64) for port in ports[:2]}
    slot = await opening_slot(inr, ports[0], 711, 0, data[ports[0]])
    await inr.contribute(port=ports[1], gid=711, seq=0, data=data[ports[1]])
    await inr.expect_up(711, 0)
    await inr.cycles(64)
    flip_top(dut, slot, 0, *DOUBLE_DATA)
    inr.model.poison_input(711, 0)
    transfer = await inr.parent_control(Opcode.RETX_REQUEST, 711, 0)
    assert transfer.outcome.action == "resend"
    inr.model.memory_error(711, 0)
    await inr.wait_abort(711, 0, Direction.UP)
    await inr.wait_abort(711, 0, Direction.DOWN)
    await inr.check_faults()
    for port in ports[:2]:
        transfer = await inr.contribute(port=port, gid=711, seq=1, data=data[port])
        assert transfer.outcome.action in ("accepted", "complete"), transfer.outcome
    partial = await inr.expect_up(711, 1)
    await inr.parent_result(711, 1, partial)
    await inr.wait_multicast(711, 1)
    await inr.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ecc_double_bit_last_merge(dut):
    """An uncorrectable word met by the completing merge at the root aborts with ABORT to every child."""
    inr = await started(dut)
    rng = inr.np_rng
    ports = [3, 19, 51]
    await inr.group_create(gid=720, children=mask_of(ports), root=True, quota=2)
    data = {port: exact_values(rng, DType.FP32, 200) for port in ports}
    slot = await opening_slot(inr, ports[0], 720, 0, data[ports[0]])
    await inr.contribute(port=ports[1], gid=720, seq=0, data=data[ports[1]])
    await inr.cycles(MERGE_CYCLES)

    # Merge counts in four consecutive words, one in each bank
    flip_top(dut, slot, 2, *DOUBLE_DATA)
    for beat in range(3, 7):
        flip_top(dut, slot, beat, *DOUBLE_COUNT)
    inr.model.poison_input(720, 0)
    transfer = await inr.contribute(port=ports[2], gid=720, seq=0, data=data[ports[2]])
    assert transfer.outcome.action == "complete"
    inr.model.memory_error(720, 0, words=5)
    multicast = await inr.wait_multicast(720, 0)
    assert multicast.discard, "multicast of a poisoned result without the discard flag"
    await inr.wait_abort(720, 0, Direction.DOWN)
    await inr.check_faults()
    transfer = await inr.contribute(port=ports[0], gid=720, seq=0, data=data[ports[0]])
    assert transfer.outcome.action == "abort_to_sender"
    await inr.finish()


# ------------------------------------------------------------------------------
# Retained result about to be replayed
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ecc_poisoned_retain(dut):
    """A double-bit error in a retained result discards the replay that finds it, and later duplicates get ABORT."""
    inr = await started(dut)
    rng = inr.np_rng
    ports = [4, 20]
    await inr.group_create(gid=730, children=mask_of(ports), root=True, quota=2)
    data = {port: exact_values(rng, DType.FP32, 100) for port in ports}
    slot = await opening_slot(inr, ports[0], 730, 0, data[ports[0]])
    await inr.contribute(port=ports[1], gid=730, seq=0, data=data[ports[1]])
    await inr.wait_multicast(730, 0)
    await inr.cycles(64)

    flip_top(dut, slot, 1, *DOUBLE_DATA)
    inr.model.poison_input(730, 0)
    transfer = await inr.contribute(port=ports[0], gid=730, seq=0, data=data[ports[0]])
    assert transfer.outcome.action == "replay"
    replay = await inr.wait_replay(730, 0, ports[0])
    assert replay.discard, "replay of a poisoned word without the discard flag"
    inr.model.memory_error(730, 0)
    await inr.cycles(MERGE_CYCLES)

    for port in ports:
        transfer = await inr.contribute(port=port, gid=730, seq=0, data=data[port])
        assert transfer.outcome.fault == FaultKind.POISONED_RETAIN, transfer.outcome
        await inr.wait_abort(730, 0, Direction.DOWN, port=port)
    await inr.check_faults()
    await inr.finish()


# ------------------------------------------------------------------------------
# Many poisoned slots at once
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ecc_poison_burst(dut):
    """Uncorrectable words in four banks of eight open slots, met together, abort every operation."""
    inr = await started(dut)
    rng = inr.np_rng
    operations = 8
    beats = 4
    gids = [740 + index for index in range(operations)]
    data = {}
    slots = {}
    order = {}
    for index, gid in enumerate(gids):
        ports = [index, 16 + (index + 3) % 16, 32 + (index + 6) % 16]
        order[gid] = ports[index % 3:] + ports[:index % 3]
        await inr.group_create(gid=gid, children=mask_of(ports), parent_port=60, root=index % 2 == 0, quota=1,
                               rank=index)
        data[gid] = {port: exact_values(rng, DType.FP32, 32 * beats) for port in ports}
        opener = order[gid][0]
        slots[gid] = await opening_slot(inr, opener, gid, 0, data[gid][opener])
    assert len(set(slots.values())) == operations

    # Every word of the four beats, so each bank meets one error per slot
    for gid in gids:
        for beat in range(beats):
            flip_top(dut, slots[gid], beat, *DOUBLE_DATA)
    transfers = []
    for gid in gids:
        port = order[gid][1]
        transfers.append(inr.queue(slice_of(port), inr.contribution_frame(port, gid, 0, data[gid][port])))
    for transfer in transfers:
        await inr.wait_transfer(transfer)
    for gid in gids:
        inr.model.memory_error(gid, 0, words=beats)
    for gid in gids:
        await inr.wait_abort(gid, 0, Direction.DOWN)
    await inr.check_faults()

    # Each aborted operation answers its last child with ABORT
    for gid in gids:
        port = order[gid][2]
        transfer = await inr.contribute(port=port, gid=gid, seq=0, data=data[gid][port])
        assert transfer.outcome.action == "abort_to_sender"
    await inr.finish()
