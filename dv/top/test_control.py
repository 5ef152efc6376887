# ==============================================================================
# test_control.py : control packets from tree neighbors and timers
# ==============================================================================

import cocotb
import numpy as np

from env import Inr, mask_of
from env.data import exact_values
from model import (SLOT_VISIT_PERIOD, Direction, DType, NackReason, Opcode,
                   Reg, State)

# Cycles from a first beat to its event, and from a timer event to its packet
TIMER_SLACK = 96

# Aborts wait this long after a contribution so that no beat is still merging
MERGE_CYCLES = 100


async def started(dut, **options) -> Inr:
    inr = Inr(dut)
    await inr.start(**options)
    return inr


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_parent_control(dut):
    """RETX_REQUEST, NACK, RESULT and ABORT from the parent."""
    inr = await started(dut)
    rng = inr.np_rng
    children = [8, 24, 40]
    await inr.group_create(gid=80, children=mask_of(children), parent_port=56, root=False, quota=8, rank=9)
    values = {seq: {port: exact_values(rng, DType.FP32, 200) for port in children} for seq in range(8)}

    async def complete(seq):
        for port in children:
            await inr.contribute(port=port, gid=80, seq=seq, data=values[seq][port])
        partial = await inr.expect_up(80, seq)
        await inr.cycles(64)
        return partial

    # Request for an unseen operation
    transfer = await inr.parent_control(Opcode.RETX_REQUEST, 80, 2)
    assert transfer.outcome.action == "forward"
    await inr.wait_retransmit_request(80, 2)

    # Request for a sent partial
    partial = await complete(0)
    transfer = await inr.parent_control(Opcode.RETX_REQUEST, 80, 0)
    assert transfer.outcome.action == "resend"
    await inr.wait_packet(lambda packet: len(inr.arrivals.get((Opcode.CONTRIBUTION, 80, 0), [])) == 2,
                          what="resend of the partial")

    # NACKs that wait for a retry
    for reason in (NackReason.NO_SLOT, NackReason.WINDOW):
        transfer = await inr.parent_control(Opcode.NACK, 80, 0, reason)
        assert transfer.outcome.action == "resend_later"

    # RESULT, then a second one
    await inr.parent_result(80, 0, partial + 1)
    await inr.wait_multicast(80, 0)
    transfer = await inr.parent_result(80, 0, partial + 1)
    assert transfer.outcome.action == "unexpected"
    for opcode in (Opcode.RETX_REQUEST, Opcode.ABORT):
        transfer = await inr.parent_control(opcode, 80, 0)
        assert transfer.outcome.action == "unexpected"
    transfer = await inr.parent_control(Opcode.NACK, 80, 0, NackReason.STALE)
    assert transfer.outcome.action == "unexpected"

    # Stale NACK from the parent
    await complete(1)
    transfer = await inr.parent_control(Opcode.NACK, 80, 1, NackReason.STALE)
    assert transfer.outcome.action == "aborted"
    await inr.wait_abort(80, 1, Direction.DOWN)
    transfer = await inr.contribute(port=24, gid=80, seq=1, data=values[1][24])
    assert transfer.outcome.action == "abort_to_sender"
    await inr.wait_abort(80, 1, Direction.DOWN, port=24)

    # ABORT from the parent
    await inr.contribute(port=8, gid=80, seq=2, data=values[2][8])
    await inr.cycles(MERGE_CYCLES)
    transfer = await inr.parent_control(Opcode.ABORT, 80, 2)
    assert transfer.outcome.action == "aborted"
    await inr.wait_abort(80, 2, Direction.DOWN)
    transfer = await inr.parent_control(Opcode.ABORT, 80, 4)
    assert transfer.outcome.action == "aborted"
    transfer = await inr.contribute(port=40, gid=80, seq=4, data=values[4][40])
    assert transfer.outcome.action == "abort_to_sender"

    # ABORT from a child
    await inr.contribute(port=8, gid=80, seq=3, data=values[3][8])
    await inr.cycles(MERGE_CYCLES)
    transfer = await inr.child_abort(port=40, gid=80, seq=3)
    assert transfer.outcome.action == "aborted"
    await inr.wait_abort(80, 3, Direction.UP)
    await inr.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_root_control(dut):
    """ABORT from a child at the root, and packets no state expects."""
    inr = await started(dut)
    children = [1, 33]
    await inr.group_create(gid=81, children=mask_of(children), root=True, dtype="int32", quota=4)
    data = np.arange(64, dtype=np.int32)
    await inr.contribute(port=1, gid=81, seq=0, data=data)
    await inr.cycles(MERGE_CYCLES)
    transfer = await inr.child_abort(port=33, gid=81, seq=0)
    assert transfer.outcome.action == "aborted"
    abort = await inr.wait_abort(81, 0, Direction.DOWN)
    assert abort.multicast
    for port in children:
        await inr.contribute(port=port, gid=81, seq=1, data=data)
    await inr.wait_multicast(81, 1)
    transfer = await inr.child_abort(port=1, gid=81, seq=1)
    assert transfer.outcome.action == "unexpected"
    await inr.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_retry_deadlines(dut):
    """Retransmit requests, resends and the abort deadline, each in its time window."""
    timeout = 1024
    inr = await started(dut, timeout=timeout)
    assert await inr.read(Reg.TIMEOUT) == timeout
    children = [8, 24]
    for gid in (82, 83):
        await inr.group_create(gid=gid, children=mask_of(children), parent_port=50, root=False, quota=4, rank=3)
    data = np.ones(100, np.float32)

    # Group 82 misses a child, group 83 misses its parent
    first = await inr.contribute(port=8, gid=82, seq=0, data=data)
    opened = await inr.contribute(port=8, gid=83, seq=0, data=data)
    await inr.contribute(port=24, gid=83, seq=0, data=data)
    await inr.expect_up(83, 0)
    starts = {82: first.start_cycle, 83: opened.start_cycle}

    # The model takes each retry and abort from its deadline
    await inr.cycles(max(starts.values()) + 4 * timeout + TIMER_SLACK - inr.cycle)
    await inr.cycles(200)

    # Each deadline may fire up to one wheel period early
    for gid, opcode, skip in ((82, Opcode.RETX_REQUEST, 0), (83, Opcode.CONTRIBUTION, 1)):
        sent = inr.arrivals.get((opcode, gid, 0), [])[skip:]
        sent += [packet for packet in inr.arrivals.get((Opcode.ABORT, gid, 0), [])
                 if packet.header.direction == Direction.UP]
        offsets = [packet.start_cycle - starts[gid] for packet in sent]
        assert len(offsets) == 4, f"group {gid}: {len(offsets)} retries and aborts, expected 4"
        for attempt, offset in enumerate(offsets, start=1):
            assert attempt * timeout - SLOT_VISIT_PERIOD <= offset <= attempt * timeout + TIMER_SLACK, \
                f"group {gid}: step {attempt} came {offset} cycles after the first contribution"
        assert inr.model.state_of(gid, 0) == State.ABORTED
    for packet in inr.arrivals.get((Opcode.RETX_REQUEST, 82, 0), []):
        assert packet.multicast and packet.destination == 1 << 24, \
            f"retransmit request to {packet.destination:#x}, expected the missing child 24 only"
    await inr.finish()
