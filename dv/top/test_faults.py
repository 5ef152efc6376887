# ==============================================================================
# test_faults.py : fault records, counters, interrupt and timer registers
# ==============================================================================

import collections

import cocotb
import numpy as np

from env import SLICE_PORTS, SLICES, SLVERR, Inr, mask_of, slice_of
from env.data import exact_values
from env.memory import data_bit, flip_top
from model import (BEAT_BYTES, COUNTERS, SLOT_VISIT_PERIOD, WAITING_SENDS,
                   Beat, Counter, Direction, DType, FaultKind, Frame, Header,
                   NackReason, Opcode, Operator, Reg, build_frame,
                   contiguous_keep, counter_address)
from model.packet import FAULT_QUEUE_DEPTH
from test_ecc import DOUBLE_DATA, MERGE_CYCLES, opening_slot

OVERFLOW_EXTRA  = 6
DROP_BURST      = 40
REPLAY_BURST    = 80

# Beats of a 1,024-element contribution taken before its ingress stalls, the
# wait on each side of the abort, longer than any word takes to merge, and the
# beat rates at which the rest follows
STALL_BEATS     = 8
STALL_CYCLES    = 600
STALL_RATES     = (1.0, 0.25)

# Two per egress port
SEND_CONTEXTS   = 8

# Cycles from a first beat to its event, and from an event to its packet
EVENT_SLACK = 64

# One-beat bad headers per ingress, the share of them that only the event
# pipeline can refuse, and the wait for the engine to go quiet after them
BURST_PACKETS = 320
CONTEXT_SHARE = 0.2
BURST_QUIET   = 300

# Group of the context errors, one child on each slice, and a group never created
BURST_GROUP   = 820
BURST_CHILD   = 2
ABSENT_GROUP  = 900

HEADER_COUNTERS = [Counter.HDR_CRC, Counter.HDR_LENGTH, Counter.HDR_OPCODE, Counter.HDR_TYPE,
                   Counter.HDR_OPERATOR, Counter.HDR_COUNT, Counter.HDR_MEMBERSHIP]


async def expect_records(inr: Inr, *kinds):
    """The model expects exactly these kinds, and the queue holds them after the interrupt."""
    wanted = sorted(int(record.kind) for record in inr.model.faults)
    assert wanted == sorted(int(kind) for kind in kinds), \
        f"stimulus raised {[FaultKind(kind).name for kind in wanted]} in the model"
    await inr.check_faults()


def short_frame(raw: bytes, length: int) -> Frame:
    return Frame([Beat(raw[:length].ljust(BEAT_BYTES, b"\0"), contiguous_keep(length), True)])


def drop_pending(inr: Inr, opcode, gid: int, sent: Counter, dropped: Counter) -> int:
    """Expected packets still missing after a drain were dropped by the engine. Returns how many."""
    missing = [expected for expected in inr.scoreboard.pending
               if expected.header.opcode == opcode and expected.header.group == gid]
    for expected in missing:
        inr.scoreboard.pending.remove(expected)
    inr.model.counters[sent] -= len(missing)
    inr.model.counters[dropped] += len(missing)
    return len(missing)


async def blocked_egress(inr: Inr, burst):
    """Run burst() with every egress port stalled, then open them again."""
    inr.set_backpressure(0.0)
    await burst()
    await inr.cycles(200)
    inr.set_backpressure(1.0)
    await inr.wait_idle()
    await inr.cycles(200)


# ------------------------------------------------------------------------------
# Every fault kind, every counter and the interrupt
# ------------------------------------------------------------------------------


async def interrupt_enable_and_clear(inr: Inr):
    bad = Header(opcode=Opcode.CONTRIBUTION, group=800, seq=0, rank=2, count=1).with_fields(crc=0)
    await inr.send(0, build_frame(bad, bytes(4)))
    await inr.cycles(50)
    assert await inr.read(Reg.IRQ_STATUS) == 1
    assert not int(inr.dut.o_irq.value), "o_irq high with IRQ_ENABLE clear"
    await inr.write(Reg.IRQ_ENABLE, 1)
    await inr.cycles(4)
    assert int(inr.dut.o_irq.value), "o_irq low after IRQ_ENABLE was set"
    await inr.write(Reg.IRQ_ENABLE, 0)
    await inr.cycles(4)
    assert not int(inr.dut.o_irq.value), "o_irq high after IRQ_ENABLE was cleared"
    assert await inr.read(Reg.IRQ_STATUS) == 1, "clearing IRQ_ENABLE changed IRQ_STATUS"
    await inr.write(Reg.IRQ_ENABLE, 1)
    await expect_records(inr, FaultKind.HDR_CRC)
    assert await inr.read(Reg.IRQ_STATUS) == 0
    assert await inr.read(Reg.FAULT_LEVEL) == 0


async def header_faults(inr: Inr):
    good = Header(opcode=Opcode.CONTRIBUTION, dtype=DType.FP32, group=800, seq=0, rank=2, count=16)
    payload = bytes(64)
    wrong_crc = Header.decode(good.encode()).crc ^ 0x80
    cases = [
        (build_frame(good.with_fields(crc=wrong_crc), payload), FaultKind.HDR_CRC),
        (short_frame(good.encode() + payload, 24), FaultKind.HDR_LENGTH),
        (build_frame(good.with_fields(opcode=6), payload), FaultKind.HDR_OPCODE),
        (build_frame(good.with_fields(dtype=7), payload), FaultKind.HDR_TYPE),
        (build_frame(good.with_fields(dtype=DType.INT32), payload), FaultKind.HDR_TYPE),
        (build_frame(good.with_fields(operator=3), payload), FaultKind.HDR_OPERATOR),
        (build_frame(good.with_fields(operator=2), payload), FaultKind.HDR_OPERATOR),
        (build_frame(good.with_fields(count=0), payload), FaultKind.HDR_COUNT),
        (build_frame(good.with_fields(group=1024), payload), FaultKind.HDR_MEMBERSHIP),
        (build_frame(good.with_fields(group=900), payload), FaultKind.HDR_MEMBERSHIP),
        (build_frame(good.with_fields(rank=4), payload), FaultKind.HDR_MEMBERSHIP),
    ]
    for frame, kind in cases:
        transfer = await inr.send(0, frame)
        assert transfer.outcome.fault == kind, f"{kind.name}: model gives {transfer.outcome}"
        await expect_records(inr, kind)


async def operation_faults(inr: Inr):
    """Root group 800 (children 2 and 18) and group 801 below the root (children 3 and 19)."""
    rng = inr.np_rng
    data = exact_values(rng, DType.FP32, 16)

    # Count mismatch, duplicate and replay
    await inr.contribute(port=2, gid=800, seq=0, data=data)
    transfer = await inr.contribute(port=18, gid=800, seq=0, data=exact_values(rng, DType.FP32, 17))
    assert transfer.outcome.fault == FaultKind.COUNT_MISMATCH
    await expect_records(inr, FaultKind.COUNT_MISMATCH)
    transfer = await inr.contribute(port=2, gid=800, seq=0, data=data)
    assert transfer.outcome.action == "duplicate"
    await inr.contribute(port=18, gid=800, seq=0, data=data)
    await inr.wait_multicast(800, 0)
    await inr.cycles(64)
    transfer = await inr.contribute(port=2, gid=800, seq=0, data=data)
    assert transfer.outcome.action == "replay"
    await inr.wait_replay(800, 0, 2)

    # Stale, window and no-slot NACKs
    transfer = await inr.contribute(port=18, gid=800, seq=0x8000, data=data)
    assert transfer.outcome.action == "nack_stale"
    await inr.wait_nack(800, 0x8000, 18, NackReason.STALE)
    await expect_records(inr, FaultKind.STALE)
    transfer = await inr.contribute(port=2, gid=800, seq=8, data=data)
    assert transfer.outcome.action == "nack_window"
    transfer = await inr.contribute(port=4, gid=802, seq=0, data=data)
    assert transfer.outcome.action == "nack_no_slot"
    await inr.wait_nack(802, 0, 4, NackReason.NO_SLOT)

    # Bytes past the element count
    await inr.send(slice_of(2), inr.extended(inr.contribution_frame(2, 800, 1, data), 40))
    await inr.contribute(port=18, gid=800, seq=1, data=data)
    await inr.wait_multicast(800, 1)

    # Truncated contribution below the root
    frame = inr.contribution_frame(3, 801, 0, exact_values(rng, DType.FP32, 200))
    await inr.send(slice_of(3), inr.truncated(frame, 32 + 300))
    await inr.wait_abort(801, 0, Direction.DOWN)
    await inr.wait_abort(801, 0, Direction.UP)
    await expect_records(inr, FaultKind.TRUNCATED)

    # ABORT from a child, then a contribution to the aborted operation
    await inr.child_abort(port=19, gid=801, seq=1)
    await inr.wait_abort(801, 1, Direction.UP)
    await expect_records(inr, FaultKind.ABORT_RECEIVED)
    transfer = await inr.contribute(port=3, gid=801, seq=1, data=data)
    assert transfer.outcome.action == "abort_to_sender"
    await inr.wait_abort(801, 1, Direction.DOWN, port=3)

    # Truncated completion at the root poisons the multicast
    await inr.contribute(port=2, gid=800, seq=2, data=exact_values(rng, DType.FP32, 300))
    frame = inr.contribution_frame(18, 800, 2, exact_values(rng, DType.FP32, 300))
    await inr.send(slice_of(18), inr.truncated(frame, 32 + 700))
    multicast = await inr.wait_multicast(800, 2)
    assert multicast.discard
    await inr.wait_abort(800, 2, Direction.DOWN)
    await expect_records(inr, FaultKind.TRUNCATED, FaultKind.POISON)

    # Packets the state does not expect, a forwarded retransmit request and a resend
    transfer = await inr.parent_result(801, 2, data)
    assert transfer.outcome.action == "unexpected"
    transfer = await inr.parent_control(Opcode.RETX_REQUEST, 801, 3)
    assert transfer.outcome.action == "forward"
    await inr.wait_retransmit_request(801, 3)
    for port in (3, 19):
        await inr.contribute(port=port, gid=801, seq=4, data=data)
    partial = await inr.expect_up(801, 4)
    await inr.cycles(64)
    transfer = await inr.parent_control(Opcode.RETX_REQUEST, 801, 4)
    assert transfer.outcome.action == "resend"
    await inr.parent_result(801, 4, partial)
    await inr.wait_multicast(801, 4)

    # Parent's stale NACK in UPWAIT
    for port in (3, 19):
        await inr.contribute(port=port, gid=801, seq=5, data=data)
    await inr.expect_up(801, 5)
    transfer = await inr.parent_control(Opcode.NACK, 801, 5, reason=NackReason.STALE)
    assert transfer.outcome.action == "aborted"
    await inr.wait_abort(801, 5, Direction.DOWN)
    await expect_records(inr, FaultKind.ABORT_RECEIVED)


async def memory_faults(inr: Inr):
    """A corrected word, then a retained result poisoned before its replay."""
    data = exact_values(inr.np_rng, DType.FP32, 64)
    slot = await opening_slot(inr, 2, 800, 4, data)
    flip_top(inr.dut, slot, 1, data_bit(7, 9))
    inr.model.counters[Counter.ECC_CORRECTED] += 1
    await inr.contribute(port=18, gid=800, seq=4, data=data)
    await inr.wait_multicast(800, 4)
    await inr.cycles(64)

    flip_top(inr.dut, slot, 0, *DOUBLE_DATA)
    inr.model.poison_input(800, 4)
    transfer = await inr.contribute(port=18, gid=800, seq=4, data=data)
    assert transfer.outcome.action == "replay"
    await inr.wait_replay(800, 4, 18)
    inr.model.memory_error(800, 4)
    await inr.cycles(MERGE_CYCLES)
    transfer = await inr.contribute(port=2, gid=800, seq=4, data=data)
    assert transfer.outcome.fault == FaultKind.POISONED_RETAIN
    await inr.wait_abort(800, 4, Direction.DOWN, port=2)
    await expect_records(inr, FaultKind.POISONED_RETAIN)


async def dropped_sends(inr: Inr):
    rng = inr.np_rng
    data = exact_values(rng, DType.FP32, 16)

    # Window NACKs beyond the control queue while the egress is stalled
    async def nacks():
        for _ in range(DROP_BURST):
            transfer = await inr.contribute(port=2, gid=800, seq=9, data=data)
            assert transfer.outcome.action == "nack_window"
    await blocked_egress(inr, nacks)
    dropped = drop_pending(inr, Opcode.NACK, 800, Counter.NACK_WINDOW, Counter.CTRL_DROPPED)
    inr.log.info("%d of %d window NACKs dropped", dropped, DROP_BURST)
    assert 0 < dropped < DROP_BURST, f"{dropped} of {DROP_BURST} NACKs dropped with the egress stalled"

    # Replays past the waiting limit
    for port in (2, 18):
        await inr.contribute(port=port, gid=800, seq=3, data=data)
    await inr.wait_multicast(800, 3)
    await inr.cycles(64)

    # Past WAITING_SENDS + SEND_CONTEXTS a replay is dropped however the
    # earlier ones were split between contexts and the queue
    before = await inr.read(counter_address(Counter.SEND_DROPPED))
    inr.set_backpressure(0.0)
    for _ in range(REPLAY_BURST):
        transfer = await inr.contribute(port=18, gid=800, seq=3, data=data)
        assert transfer.outcome.action == "replay"
    await inr.cycles(200)
    dropped = await inr.read(counter_address(Counter.SEND_DROPPED)) - before
    inr.log.info("%d of %d replays dropped", dropped, REPLAY_BURST)
    assert REPLAY_BURST - WAITING_SENDS - SEND_CONTEXTS <= dropped <= REPLAY_BURST - WAITING_SENDS, \
        f"SEND_DROPPED rose by {dropped} for {REPLAY_BURST} replays with the egress stalled"

    # Drain
    inr.set_backpressure(1.0)
    await inr.wait_idle(timeout=20_000)
    await inr.cycles(1_000)
    drained = await inr.read(counter_address(Counter.SEND_DROPPED)) - before
    assert drained == dropped, f"SEND_DROPPED rose by {drained - dropped} during the drain"

    # The model moves each missing replay from REPLAYS to SEND_DROPPED
    missing = [expected for expected in inr.scoreboard.pending
               if expected.kind == "replay" and expected.header.group == 800 and expected.header.seq == 3]
    assert len(missing) == dropped, f"{len(missing)} replays missing after the drain, {dropped} dropped"
    for expected in missing:
        assert expected.optional, f"{expected.describe()} missing with fewer than {WAITING_SENDS} waiting"
        inr.scoreboard.pending.remove(expected)
        expected.on_missing()


async def queue_overflow(inr: Inr):
    """More stale records than the queue holds, from the event pipeline and spaced out."""
    data = np.ones(16, np.float32)
    older = (inr.model.groups[800].base + 0x8000) % 0x10000
    for _ in range(FAULT_QUEUE_DEPTH + OVERFLOW_EXTRA):
        transfer = await inr.contribute(port=2, gid=800, seq=older, data=data)
        assert transfer.outcome.action == "nack_stale"
        await inr.cycles(8)
    await inr.wait_idle()
    assert await inr.read(Reg.FAULT_LEVEL) == FAULT_QUEUE_DEPTH
    assert await inr.read(Reg.FAULT_OVERFLOW) == OVERFLOW_EXTRA
    records = await inr.faults()
    assert len(records) == FAULT_QUEUE_DEPTH, f"{len(records)} records read from a full queue"
    assert all(record == (FaultKind.STALE, 800, older, 0, 2) for record in records), records[:4]
    assert await inr.read(Reg.FAULT_OVERFLOW) == OVERFLOW_EXTRA, "popping changed FAULT_OVERFLOW"
    assert not int(inr.dut.o_irq.value)
    problems = inr.counter_mismatches(await inr.read_counters())
    assert not problems, "; ".join(problems)
    problems = inr.scoreboard.report()
    assert not problems, "; ".join(problems)
    inr.fault_log = []
    inr.model.faults = []


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_faults_and_counters(dut):
    """Every fault kind, every counter, queue overflow, the interrupt and the abort deadline."""
    inr = Inr(dut)
    await inr.start(irq=False)

    # Root, below the root, without quota, below the root again for the words
    # that reach a freed slot, and one holding the rest of the pool
    await inr.group_create(gid=800, children=mask_of([2, 18]), root=True, quota=4)
    await inr.group_create(gid=801, children=mask_of([3, 19]), parent_port=62, root=False, quota=4, rank=5)
    await inr.group_create(gid=802, children=mask_of([4]), root=True, quota=0)
    await inr.group_create(gid=805, children=mask_of([3, 19]), parent_port=62, root=False, quota=2, rank=5)
    await inr.group_create(gid=803, children=mask_of([5]), root=True, quota=inr.model.unreserved())

    await interrupt_enable_and_clear(inr)
    await header_faults(inr)
    await operation_faults(inr)
    await memory_faults(inr)
    await dropped_sends(inr)
    await stalled_across_abort(inr, 805, 0, [3, 19], 1.0)
    await inr.finish()

    for index in range(COUNTERS):
        assert inr.model.counters[index] > 0, f"no stimulus for counter {Counter(index).name}"
    await queue_overflow(inr)

    # Abort deadline, with short timers after a reset
    await inr.reset()
    await inr.wait_initialized()
    await abort_deadline(inr)


# ------------------------------------------------------------------------------
# Words that reach a freed slot
# ------------------------------------------------------------------------------


async def stalled_across_abort(inr: Inr, gid: int, seq: int, ports, rate: float) -> tuple:
    """A 1,024-element contribution from ports[0] stalls in its payload while ports[1]
    aborts its operation, then resumes at the given beat rate. Returns the rises of
    STALE_BEATS at the ports and in the model."""
    address = counter_address(Counter.STALE_BEATS)
    before = (await inr.read(address), int(inr.model.counters[Counter.STALE_BEATS]))
    ingress = slice_of(ports[0])
    data = exact_values(inr.np_rng, DType.FP32, 1024)
    transfer = inr.queue(ingress, inr.contribution_frame(ports[0], gid, seq, data))
    await inr.stall_after(ingress, transfer, STALL_BEATS)
    assert transfer.outcome.action == "accepted", transfer.outcome
    await inr.cycles(STALL_CYCLES)
    await inr.child_abort(port=ports[1], gid=gid, seq=seq)
    await inr.wait_abort(gid, seq, Direction.UP)
    await inr.cycles(STALL_CYCLES)
    inr.sources[ingress].gaps.on_probability = rate
    await inr.wait_transfer(transfer)
    inr.resume(ingress)
    await inr.cycles(STALL_CYCLES)
    await expect_records(inr, FaultKind.ABORT_RECEIVED)
    return (await inr.read(address) - before[0], int(inr.model.counters[Counter.STALE_BEATS]) - before[1])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_stale_beats(dut):
    """Words of an accepted contribution that arrive after its operation was aborted are dropped and counted."""
    inr = Inr(dut)
    await inr.start()
    ports = [3, 19]
    await inr.group_create(gid=805, children=mask_of(ports), parent_port=62, root=False, quota=2, rank=5)

    # Word w is complete with beat w + 1, so the words after the stall are dropped
    stale = 1024 // 32 - (STALL_BEATS - 1)
    mismatches = []
    for seq, rate in enumerate(STALL_RATES):
        seen, expected = await stalled_across_abort(inr, 805, seq, ports, rate)
        assert expected == stale, f"model drops {expected} words, expected {stale}"
        if seen != expected:
            mismatches.append(f"STALE_BEATS rose by {seen} with {rate:.0%} of cycles carrying a beat, "
                              f"expected {expected}")
    assert not mismatches, "; ".join(mismatches)
    await inr.finish()


# ------------------------------------------------------------------------------
# Header errors on every ingress at once
# ------------------------------------------------------------------------------


def wrong_crc(header: Header) -> Header:
    return header.with_fields(crc=Header.decode(header.encode()).crc ^ 0x80)


# Refused by the ingress checks, so the record comes from its ingress
INGRESS_ERRORS = [
    (FaultKind.HDR_CRC,        lambda header: build_frame(wrong_crc(header), bytes(4))),
    (FaultKind.HDR_LENGTH,     lambda header: short_frame(header.encode(), 24)),
    (FaultKind.HDR_OPCODE,     lambda header: build_frame(header.with_fields(opcode=6))),
    (FaultKind.HDR_MEMBERSHIP, lambda header: build_frame(header.with_fields(group=header.group + 1024), bytes(4))),
    (FaultKind.HDR_MEMBERSHIP, lambda header: build_frame(header.with_fields(rank=header.rank + 64), bytes(4))),
    (FaultKind.HDR_TYPE,       lambda header: build_frame(header.with_fields(dtype=7), bytes(4))),
    (FaultKind.HDR_OPERATOR,   lambda header: build_frame(header.with_fields(operator=3), bytes(4))),
    (FaultKind.HDR_COUNT,      lambda header: build_frame(header.with_fields(count=0), bytes(4))),
    (FaultKind.HDR_COUNT,      lambda header: build_frame(header.with_fields(count=2000), bytes(4))),
]

# Refused against the group context, so the record comes from the event pipeline
CONTEXT_ERRORS = [
    (FaultKind.HDR_MEMBERSHIP, lambda header: build_frame(header.with_fields(group=ABSENT_GROUP), bytes(4))),
    (FaultKind.HDR_MEMBERSHIP, lambda header: build_frame(header.with_fields(rank=header.rank + 3), bytes(4))),
    (FaultKind.HDR_MEMBERSHIP, lambda header: build_frame(
        header.with_fields(opcode=Opcode.RESULT, direction=Direction.DOWN), bytes(4))),
    (FaultKind.HDR_TYPE,       lambda header: build_frame(header.with_fields(dtype=DType.INT32), bytes(4))),
    (FaultKind.HDR_OPERATOR,   lambda header: build_frame(header.with_fields(operator=Operator.MAX), bytes(4))),
]


def burst_packet(rng, ingress: int, number: int):
    """One bad header. Returns the frame, the kind meant and whether the ingress refuses it.

    Group and rank name the packet in an ingress record, and sequence and rank
    in a pipeline record, so that no two packets share a record.
    """
    if rng.random() < CONTEXT_SHARE:
        kind, make = rng.choice(CONTEXT_ERRORS)
        header = Header(opcode=Opcode.CONTRIBUTION, group=BURST_GROUP, seq=number,
                        rank=SLICE_PORTS * ingress + BURST_CHILD, count=1)
        return make(header), kind, False
    kind, make = rng.choice(INGRESS_ERRORS)
    header = Header(opcode=Opcode.CONTRIBUTION, group=100 + number, seq=number,
                    rank=SLICE_PORTS * ingress + number % SLICE_PORTS, count=1)
    return make(header), kind, True


async def pop_all(inr: Inr) -> list:
    """Read and pop every record, with FAULT_LEVEL falling by one at each pop."""
    records = []
    level = await inr.read(Reg.FAULT_LEVEL)
    while level:
        record = await inr.pop_record()
        assert record is not None, f"FAULT_HEAD0 not valid with FAULT_LEVEL {level}"
        records.append(record)
        after = await inr.read(Reg.FAULT_LEVEL)
        assert after == level - 1, f"FAULT_LEVEL went from {level} to {after} at pop {len(records)}"
        level = after
    assert not await inr.read(Reg.FAULT_HEAD0) >> 31, "FAULT_HEAD0 valid with FAULT_LEVEL 0"
    return records


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_header_error_burst(dut):
    """Bad headers on all four ingresses in every cycle overflow the header-error queues and the
    fault queue, and every record is either read or counted in FAULT_OVERFLOW."""
    inr = Inr(dut)
    await inr.start()
    children = [SLICE_PORTS * ingress + BURST_CHILD for ingress in range(SLICES)]
    await inr.group_create(gid=BURST_GROUP, children=mask_of(children), root=True, quota=0)

    # Burst, queued before the next edge so that the four ingresses start together
    transfers = []
    for number in range(BURST_PACKETS):
        for ingress in range(SLICES):
            frame, kind, at_ingress = burst_packet(inr.rng, ingress, number)
            transfers.append((inr.queue(ingress, frame), kind, at_ingress))
    while any(source.busy for source in inr.sources):
        await inr.cycles(4)
    await inr.cycles(BURST_QUIET)

    # Level and loss before any pop
    level = await inr.read(Reg.FAULT_LEVEL)
    overflow = await inr.read(Reg.FAULT_OVERFLOW)
    first = min(transfer.start_cycle for transfer, _, _ in transfers)
    last = max(transfer.start_cycle for transfer, _, _ in transfers)
    window = inr.cycle - first + 1
    irq = int(inr.dut.o_irq.value)
    records = await pop_all(inr)
    overflow_after = await inr.read(Reg.FAULT_OVERFLOW)
    counters = await inr.read_counters()

    # Every packet refused as meant, and the records it may leave
    ingress_records = collections.Counter()
    for transfer, kind, at_ingress in transfers:
        header = Header.decode(transfer.frame.header_bytes())
        assert transfer.outcome.fault == kind, \
            f"{kind.name}: model gives {transfer.outcome} for {header.describe()}"
        if at_ingress:
            ingress_records[(int(kind), header.group & 0x3FF, 0, header.rank & 0x3F)] += 1
    context_records = collections.Counter(
        (int(record.kind), record.group, record.seq, 0, record.rank)
        for record in inr.model.faults if record.group is not None)
    assert sum(ingress_records.values()) + sum(context_records.values()) == len(transfers) \
        == len(inr.model.faults), "model records do not match the packets sent"

    problems = []
    for kind, group, seq, slot, rank in records:
        if ingress_records[(kind, group, slot, rank)] > 0:
            ingress_records[(kind, group, slot, rank)] -= 1
        elif context_records[(kind, group, seq, slot, rank)] > 0:
            context_records[(kind, group, seq, slot, rank)] -= 1
        else:
            problems.append(f"record of no packet sent: kind {kind} group {group} seq {seq} "
                            f"slot {slot} rank {rank}")

    # Counters as the model has them, and every lost record in FAULT_OVERFLOW
    header_errors = sum(counters[index] for index in HEADER_COUNTERS)
    for index in HEADER_COUNTERS:
        expected = int(inr.model.counters[index])
        if counters[index] != expected:
            problems.append(f"{Counter(index).name} is {counters[index]}, model gives {expected}")
    inr.loose_counters.update(HEADER_COUNTERS)
    problems += inr.counter_mismatches(counters)
    if len(records) + overflow != header_errors:
        problems.append(f"{len(records)} records read and FAULT_OVERFLOW {overflow} for {header_errors} "
                        f"header errors counted ({len(transfers)} sent)")
    if overflow_after != overflow:
        problems.append(f"FAULT_OVERFLOW went from {overflow} to {overflow_after} while the queue was popped")

    # Both loss points reached. The fault queue takes one record a cycle, so
    # it cannot lose more than one a cycle from the first bad header to the read.
    if level != FAULT_QUEUE_DEPTH or len(records) != FAULT_QUEUE_DEPTH:
        problems.append(f"FAULT_LEVEL {level} and {len(records)} records read after the burst, "
                        f"expected a full queue of {FAULT_QUEUE_DEPTH}")
    if not irq:
        problems.append("o_irq low with the fault queue full")
    if overflow <= window:
        problems.append(f"FAULT_OVERFLOW {overflow} is no more than the {window} cycles in which the fault "
                        f"queue could lose a record, so no loss at the header-error queues was counted")
    if int(inr.dut.o_irq.value):
        problems.append("o_irq high with the fault queue drained")

    # Nothing on any egress
    problems += inr.scoreboard.report(inr.cycle)
    for sink in inr.sinks:
        problems += sink.protocol_errors

    kinds = collections.Counter(kind.name for _, kind, _ in transfers)
    inr.log.info("%d packets in %d cycles (%s), %d of them refused at the ingress", len(transfers),
                 last - first + 1, ", ".join(f"{name} {count}" for name, count in sorted(kinds.items())),
                 sum(at_ingress for _, _, at_ingress in transfers))
    inr.log.info("FAULT_LEVEL %d, %d records read, FAULT_OVERFLOW %d, %d cycles from the first header to "
                 "the read, header-error counters %s", level, len(records), overflow, window,
                 ", ".join(f"{Counter(index).name} {counters[index]}" for index in HEADER_COUNTERS))
    for problem in problems:
        inr.log.error(problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# ------------------------------------------------------------------------------
# Retry and abort deadlines
# ------------------------------------------------------------------------------


async def abort_deadline(inr: Inr, timeout: int = 1024):
    await inr.configure(timeout=timeout, retention=4 * timeout, irq=True)
    await inr.group_create(gid=810, children=mask_of([6, 22]), root=True, quota=2)
    first = await inr.contribute(port=6, gid=810, seq=0, data=np.ones(8, np.float32))
    start = first.start_cycle

    # Three retransmit requests to the missing child, then ABORT down
    last = start
    for retry in range(1, 4):
        request = await inr.wait_packet(
            lambda packet: packet.header.opcode == Opcode.RETX_REQUEST and packet.start_cycle > last,
            timeout=retry * timeout + 1000, what=f"retransmit request {retry}")
        last = request.start_cycle
        when = last - start
        assert retry * timeout - SLOT_VISIT_PERIOD - EVENT_SLACK <= when <= retry * timeout + EVENT_SLACK, \
            f"retransmit request {retry} {when} cycles after the contribution, timeout {timeout}"
    abort = await inr.wait_abort(810, 0, timeout=timeout + 1000)
    when = abort.start_cycle - start
    assert 4 * timeout - SLOT_VISIT_PERIOD - EVENT_SLACK <= when <= 4 * timeout + EVENT_SLACK, \
        f"abort {when} cycles after the contribution, timeout {timeout}"
    await expect_records(inr, FaultKind.ABORT_TIMEOUT)
    await inr.finish()


# ------------------------------------------------------------------------------
# Retention rule
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_retention_rule(dut):
    """TIMEOUT above a quarter of RETENTION, or RETENTION below four TIMEOUTs, is refused."""
    inr = Inr(dut)
    await inr.start(timeout=None, retention=None, irq=False)
    timeout, retention = 4096, 16384
    writes = [
        (Reg.TIMEOUT,   4097,      False),
        (Reg.RETENTION, 16383,     False),
        (Reg.TIMEOUT,   1024,      True),
        (Reg.RETENTION, 4096,      True),
        (Reg.RETENTION, 4095,      False),
        (Reg.TIMEOUT,   10,        True),
        (Reg.RETENTION, 10,        False),
        (Reg.TIMEOUT,   1025,      False),
        (Reg.RETENTION, 1 << 22,   True),
        (Reg.TIMEOUT,   1 << 20,   True),
        (Reg.TIMEOUT,   1 << 21,   False),
        (Reg.RETENTION, 1 << 21,   False),
        (Reg.RETENTION, 1 << 22,   True),
    ]
    for address, value, accepted in writes:
        response = await inr.write_raw(address, value)
        if accepted:
            stored = max(value, 1024)
            if address == Reg.TIMEOUT:
                timeout = stored
            else:
                retention = stored
        want = (timeout, retention)
        seen = (await inr.read(Reg.TIMEOUT), await inr.read(Reg.RETENTION))
        name = Reg(address).name
        assert response == (0 if accepted else SLVERR), \
            f"write of {value} to {name} answered {response} with TIMEOUT {seen[0]} RETENTION {seen[1]}"
        assert seen == want, f"after a write of {value} to {name}: TIMEOUT, RETENTION {seen}, expected {want}"
    await inr.finish()
