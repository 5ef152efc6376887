# ==============================================================================
# test_control.py : control packets from tree neighbors and timers
# ==============================================================================

import cocotb
import numpy as np

from env import Inr, mask_of, slice_of
from env.data import exact_values
from model import (SLOT_VISIT_PERIOD, Counter, Direction, DType, NackReason,
                   Opcode, Reg, State)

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


# ------------------------------------------------------------------------------
# Packets no state expects
# ------------------------------------------------------------------------------


async def unexpected_in(inr: Inr, gid: int, seq: int, state: State, packets):
    """Send (ingress, frame) pairs to an operation in the given state. Each is dropped and counted."""
    assert inr.model.state_of(gid, seq) == state, \
        f"group {gid} seq {seq} is {inr.model.state_of(gid, seq)}, expected {state.name}"
    for ingress, frame in packets:
        transfer = await inr.send(ingress, frame)
        assert transfer.outcome.action == "unexpected", \
            f"seq {seq} in {state.name}: model gives {transfer.outcome.action}"
    await inr.cycles(MERGE_CYCLES)
    assert inr.model.state_of(gid, seq) == state
    problems = inr.counter_mismatches(await inr.read_counters())
    assert not problems, f"seq {seq} in {state.name}: " + "; ".join(problems)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_wrong_direction_every_state(dut):
    """Packets in the wrong direction in every entry state, and those a state does not take in the right one."""
    inr = await started(dut)
    rng = inr.np_rng
    gid, parent, child, other = 84, 57, 8, 24
    await inr.group_create(gid=gid, children=mask_of([child, other]), parent_port=parent, root=False,
                           quota=8, rank=6)
    values = {seq: {port: exact_values(rng, DType.FP32, 64) for port in (child, other)} for seq in range(8)}

    async def upward(seq, answer=True):
        for port in (child, other):
            await inr.contribute(port=port, gid=gid, seq=seq, data=values[seq][port])
        partial = await inr.expect_up(gid, seq)
        if answer:
            await inr.parent_result(gid, seq, partial)
            await inr.wait_multicast(gid, seq)
        await inr.cycles(64)

    # Seq 0 open below the others, so that a released entry stays RELEASED
    await inr.contribute(port=child, gid=gid, seq=0, data=values[0][child])
    await upward(1)
    await upward(2)
    await inr.contribute(port=child, gid=gid, seq=3, data=values[3][child])
    await inr.cycles(MERGE_CYCLES)
    await inr.child_abort(port=other, gid=gid, seq=3)
    await inr.wait_abort(gid, 3, Direction.UP)
    await inr.wait_abort(gid, 3, Direction.DOWN)
    await upward(5, answer=False)
    await inr.check_faults()

    def frames(seq):
        data = values[seq][child]
        down, up = slice_of(parent), slice_of(child)
        return {
            "contribution_down": (down, inr.contribution_frame(parent, gid, seq, data, direction=Direction.DOWN,
                                                               rank=0)),
            "result_up":         (up, inr.contribution_frame(child, gid, seq, data, opcode=Opcode.RESULT)),
            "retx_up":           (up, inr.control_frame(Opcode.RETX_REQUEST, gid, seq, child, Direction.UP)),
            "nack_up":           (up, inr.control_frame(Opcode.NACK, gid, seq, child, Direction.UP,
                                                        NackReason.STALE)),
            "result_down":       (down, inr.contribution_frame(parent, gid, seq, data, opcode=Opcode.RESULT,
                                                               direction=Direction.DOWN, rank=0)),
            "retx_down":         (down, inr.control_frame(Opcode.RETX_REQUEST, gid, seq, 0, Direction.DOWN)),
            "nack_down":         (down, inr.control_frame(Opcode.NACK, gid, seq, 0, Direction.DOWN,
                                                          NackReason.STALE)),
            "abort_up":          (up, inr.control_frame(Opcode.ABORT, gid, seq, child, Direction.UP)),
            "abort_down":        (down, inr.control_frame(Opcode.ABORT, gid, seq, 0, Direction.DOWN)),
        }

    # Wrong directions everywhere, and in the right direction what the state does not take
    wrong = ["contribution_down", "result_up", "retx_up", "nack_up"]
    ended = ["result_down", "retx_down", "nack_down", "abort_up", "abort_down"]
    states = {
        State.IDLE:     (6, wrong + ["result_down", "nack_down"]),
        State.COLLECT:  (0, wrong + ["result_down", "retx_down", "nack_down"]),
        State.UPWAIT:   (5, wrong),
        State.RETAIN:   (2, wrong + ended),
        State.ABORTED:  (3, wrong + ended),
        State.RELEASED: (1, wrong + ended),
    }
    before = inr.model.counters[Counter.UNEXPECTED]
    for state, (seq, names) in states.items():
        await unexpected_in(inr, gid, seq, state, [frames(seq)[name] for name in names])
    sent = sum(len(names) for _, names in states.values())
    assert inr.model.counters[Counter.UNEXPECTED] - before == sent

    # The open operations end as they would have without those packets
    await inr.contribute(port=other, gid=gid, seq=0, data=values[0][other])
    for seq in (0, 5):
        partial = await inr.expect_up(gid, seq)
        await inr.parent_result(gid, seq, partial)
        await inr.wait_multicast(gid, seq)
    transfer = await inr.contribute(port=other, gid=gid, seq=2, data=values[2][other])
    assert transfer.outcome.action == "replay"
    await inr.wait_replay(gid, 2, other)
    await inr.finish()
