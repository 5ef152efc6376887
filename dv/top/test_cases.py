# ==============================================================================
# test_cases.py : model counterexamples replayed at the top level
# ==============================================================================

from pathlib import Path

import cocotb
import numpy as np

from env import Inr, mask_of, slice_of
from model import (GROUP_VISIT_PERIOD, Counter, Direction, FaultKind,
                   NackReason, Opcode, retry_bound)

CASES = Path(__file__).resolve().parent.parent / "tests" / "cases"

# Group of every case
GID     = 17
PARENT  = 63
TIMEOUT = 1024

# Cycles for a one-beat packet to cross the engine
TRANSIT = 200

# A memory error cannot be injected from the ports. Where a case injects one,
# the replay sends a contribution that ends after one element, so that the
# padded beats are poisoned and the operation is aborted with fault TRUNCATED
# instead of POISON. Where the case needs the abort in UPWAIT, it comes from a
# child's ABORT instead (fault ABORT_RECEIVED).
COUNT = 16


class Case:
    def __init__(self, inr: Inr, name: str):
        self.inr = inr
        self.name = name
        self.counters = None
        self.data = np.arange(COUNT, dtype=np.int32) + 1

    async def setup(self, children, root=False, quota=8, filler=False, timeout=TIMEOUT):
        inr = self.inr
        inr.hold_egress(False)
        await inr.reset()
        await inr.wait_initialized()
        await inr.configure(timeout=timeout, retention=4 * timeout)
        if filler:
            await inr.group_create(gid=GID + 1, children=mask_of([40]), root=True, quota=512 - quota)
        await inr.group_create(gid=GID, children=mask_of(children), parent_port=PARENT, root=root,
                               dtype="int32", op="sum", quota=quota, rank=5)
        self.counters = await inr.read_counters()

    def frame(self, port, seq, poisoned=False):
        frame = self.inr.contribution_frame(port, GID, seq, self.data + port + 100 * seq)
        return self.inr.truncated(frame, 36) if poisoned else frame

    async def contribute(self, port, seq, poisoned=False):
        return await self.inr.send(slice_of(port), self.frame(port, seq, poisoned))

    async def timed(self, steps):
        """Contributions whose first beats are accepted the given cycles apart."""
        plan = [(at, slice_of(port), self.frame(port, seq, poisoned)) for at, port, seq, poisoned in steps]
        return await self.inr.send_apart(plan, self.name)

    async def answer(self, seq):
        """Close an operation in UPWAIT with the parent's RESULT."""
        partial = await self.inr.expect_up(GID, seq)
        await self.inr.parent_result(GID, seq, partial)
        await self.inr.wait_multicast(GID, seq)

    async def wait(self, cycles):
        await self.inr.cycles(cycles)

    async def wait_retention(self):
        await self.wait(4 * TIMEOUT + GROUP_VISIT_PERIOD + TRANSIT)

    def packets(self, opcode, seq, port=None, direction=None):
        found = []
        for packet in self.inr.arrivals.get((opcode, GID, seq), []):
            if port is not None and port not in packet.destinations():
                continue
            if direction is not None and packet.header.direction != direction:
                continue
            found.append(packet)
        return found

    def expect(self, opcode, seq, ports, count=None, reason=None, discard=None):
        for port in ports:
            found = self.packets(opcode, seq, port)
            if reason is not None:
                found = [packet for packet in found if packet.header.nack_reason == reason]
            if discard is not None:
                found = [packet for packet in found if packet.discard == discard]
            what = f"{self.name}: {Opcode(opcode).name} seq {seq} to port {port}"
            assert found, f"{what} not sent"
            if count is not None:
                assert len(found) == count, f"{what} sent {len(found)} times, expected {count}"

    def expect_none(self, opcode, seq, port):
        assert not self.packets(opcode, seq, port), f"{self.name}: {Opcode(opcode).name} seq {seq} to {port}"

    async def increments(self, **wanted):
        seen = await self.inr.read_counters()
        for name, value in wanted.items():
            index = Counter[name]
            change = seen[index] - self.counters[index]
            assert change == value, f"{self.name}: {name} rose by {change}, expected {value}"

    async def faults(self, *wanted):
        await self.inr.wait_idle()
        await self.inr.cycles(TRANSIT)
        records = await self.inr.faults(timeout=500)
        kinds = sorted((FaultKind(kind).name, seq) for kind, group, seq, _, _ in records if group == GID)
        assert kinds == sorted(wanted), f"{self.name}: fault records {kinds}, expected {sorted(wanted)}"


# ------------------------------------------------------------------------------
# Retransmission protocol cases
# ------------------------------------------------------------------------------


async def abort_after_release(case: Case):
    """Egress held so the truncation, not the partial's send-done, aborts seq 0."""
    await case.setup([3])
    case.inr.hold_egress()
    await case.contribute(3, 0, poisoned=True)
    await case.wait(TRANSIT)
    case.inr.hold_egress(False)
    await case.wait_retention()
    assert (await case.inr.parent_control(Opcode.ABORT, GID, 0)).outcome.action == "unexpected"
    await case.contribute(3, 1)
    await case.answer(1)
    case.expect(Opcode.ABORT, 0, [PARENT])
    case.expect(Opcode.CONTRIBUTION, 1, [PARENT])
    await case.increments(UNEXPECTED=1)
    await case.faults(("TRUNCATED", 0))


async def idle_base_blocks_window(case: Case):
    await case.setup([3, 20], root=True)
    await case.contribute(3, 1)
    await case.wait(TRANSIT)
    await case.inr.child_abort(port=20, gid=GID, seq=1)
    await case.wait_retention()
    for seq in range(2, 9):
        for port in (3, 20):
            await case.contribute(port, seq)
        await case.inr.wait_multicast(GID, seq)
    await case.contribute(3, 0)
    await case.inr.wait_nack(GID, 0, 3, NackReason.STALE)
    case.expect(Opcode.ABORT, 1, [3, 20])
    for seq in range(2, 9):
        case.expect(Opcode.RESULT, seq, [3, 20])
    await case.increments(NACK_WINDOW=0)
    await case.faults(("ABORT_RECEIVED", 1), ("STALE", 0))


async def multicast_after_release(case: Case):
    await case.setup([3, 20], root=True)
    case.inr.hold_egress()
    for seq in range(5):
        for port in (3, 20):
            await case.contribute(port, seq)
    await case.wait(TRANSIT)
    case.inr.hold_egress(False)
    for seq in range(5):
        await case.inr.wait_multicast(GID, seq)
    await case.contribute(3, 0)
    await case.inr.wait_nack(GID, 0, 3, NackReason.STALE)
    for seq in range(5):
        case.expect(Opcode.RESULT, seq, [3, 20])
    await case.faults(("STALE", 0))


async def nack_after_abort(case: Case):
    """The abort in UPWAIT comes from the child's ABORT."""
    await case.setup([3])
    await case.contribute(3, 0)
    await case.inr.expect_up(GID, 0)
    await case.wait(TRANSIT)
    await case.inr.child_abort(port=3, gid=GID, seq=0)
    await case.inr.wait_abort(GID, 0, Direction.UP)
    assert (await case.inr.parent_control(Opcode.NACK, GID, 0, NackReason.STALE)).outcome.action == "unexpected"
    await case.wait_retention()
    assert (await case.inr.parent_control(Opcode.NACK, GID, 0, NackReason.STALE)).outcome.action == "unexpected"
    await case.wait(TRANSIT)
    case.expect(Opcode.ABORT, 0, [3, PARENT], count=1)
    await case.increments(UNEXPECTED=2)
    await case.faults(("ABORT_RECEIVED", 0))


async def parent_abort_opens_no_entry(case: Case):
    await case.setup([3])
    assert (await case.inr.parent_control(Opcode.ABORT, GID, 1)).outcome.action == "aborted"
    await case.wait_retention()
    await case.contribute(3, 0)
    await case.answer(0)
    await case.contribute(3, 1)
    await case.inr.wait_nack(GID, 1, 3, NackReason.STALE)
    case.expect(Opcode.ABORT, 1, [3], count=1)
    case.expect(Opcode.CONTRIBUTION, 0, [PARENT])
    case.expect(Opcode.NACK, 1, [3], reason=NackReason.STALE)
    case.expect_none(Opcode.NACK, 0, 3)
    await case.faults(("ABORT_RECEIVED", 1), ("STALE", 1))


async def send_done_after_release(case: Case):
    await case.setup([3])
    case.inr.hold_egress()
    await case.contribute(3, 0, poisoned=True)
    await case.wait_retention()
    case.inr.hold_egress(False)
    await case.contribute(3, 1)
    await case.answer(1)
    case.expect(Opcode.ABORT, 0, [3, PARENT])
    case.expect(Opcode.CONTRIBUTION, 0, [PARENT], discard=True)
    case.expect(Opcode.CONTRIBUTION, 1, [PARENT], discard=False)
    await case.faults(("TRUNCATED", 0))


# ------------------------------------------------------------------------------
# Event pipeline cases
# ------------------------------------------------------------------------------
#
# Port 3 enters on ingress 0 and port 20 on ingress 1, as in the cases. The
# replay places the first beats of one-beat contributions the case's number of
# cycles apart at the ingress ports. Each ingress adds the same latency to the
# event pipeline, so the spacing at its input is the same unless two headers
# meet at its arbiter in one cycle, which no case asks for. Slot numbers are
# not visible at the ports, so "distinct slots" is checked through the partials,
# each of which must carry only its own children's data.


def pipe_case(steps, then=(), duplicates=None, window_nacks=None, up_before=()):
    async def replay(case: Case):
        await case.setup([3, 20], timeout=1 << 16)
        await case.timed([(at, port, seq, False) for at, port, seq in steps])
        await case.wait(TRANSIT)
        for seq in range(16):
            if seq not in up_before:
                case.expect_none(Opcode.CONTRIBUTION, seq, PARENT)
        for port, seq in then:
            await case.contribute(port, seq)
        for seq in sorted(set(up_before) | {seq for _, seq in then}):
            await case.inr.expect_up(GID, seq)
            case.expect(Opcode.CONTRIBUTION, seq, [PARENT], count=1)
        await case.wait(TRANSIT)
        wanted = {}
        if duplicates is not None:
            wanted["DUPLICATES"] = duplicates
        if window_nacks is not None:
            wanted["NACK_WINDOW"] = window_nacks
        await case.increments(**wanted)
        await case.faults()
    return replay


async def slot_reuse_after_poison(case: Case):
    """Seq 1 waits for the ABORT of seq 0, because a slot freed a few cycles earlier may still be refused."""
    await case.setup([3, 20], quota=1, filler=True, timeout=1 << 16)
    await case.timed([(0, 3, 0, True)])
    await case.inr.wait_abort(GID, 0)
    transfer = await case.contribute(20, 1)
    assert transfer.outcome.action == "accepted"
    await case.wait(TRANSIT)
    case.expect_none(Opcode.CONTRIBUTION, 1, PARENT)
    await case.contribute(3, 1)
    await case.inr.expect_up(GID, 1)
    case.expect(Opcode.ABORT, 0, [3, 20, PARENT])
    await case.faults(("TRUNCATED", 0))


async def abort_queue_room(case: Case):
    """Every egress is held from the start to past the abort deadline of seq 0."""
    await case.setup([3, 20])
    case.inr.hold_egress()
    await case.timed([(0, 3, 1, True), (1, 20, 0, False), (2, 3, 0, False)])
    opened = max(operation.opened for operation in case.inr.model.operations)
    await case.wait(opened + retry_bound(TIMEOUT) + TRANSIT - case.inr.cycle)
    case.inr.hold_egress(False)
    await case.inr.wait_abort(GID, 0, Direction.UP)
    await case.wait(TRANSIT)
    for seq in (0, 1):
        case.expect(Opcode.ABORT, seq, [3, 20, PARENT])
    await case.increments(CTRL_DROPPED=0)
    await case.faults(("TRUNCATED", 1), ("ABORT_TIMEOUT", 0))


REPLAYS = {
    "model_abort_after_release":           abort_after_release,
    "model_idle_base_blocks_window":       idle_base_blocks_window,
    "model_multicast_after_release":       multicast_after_release,
    "model_nack_after_abort":              nack_after_abort,
    "model_parent_abort_opens_no_entry":   parent_abort_opens_no_entry,
    "model_send_done_after_release":       send_done_after_release,
    "model_pipe_abort_queue_room":         abort_queue_room,
    "model_pipe_slot_reuse_after_poison":  slot_reuse_after_poison,
    "model_pipe_alloc_1_apart":            pipe_case([(0, 3, 0), (1, 3, 1)], then=[(20, 0), (20, 1)]),
    "model_pipe_alloc_2_apart":            pipe_case([(0, 3, 0), (2, 3, 1)], then=[(20, 0), (20, 1)]),
    "model_pipe_alloc_3_apart":            pipe_case([(0, 3, 0), (2, 20, 0), (3, 20, 1)], then=[(3, 1)],
                                                     up_before=(0,)),
    "model_pipe_same_op_1_apart":          pipe_case([(0, 3, 0), (1, 3, 0)], then=[(20, 0)], duplicates=1),
    "model_pipe_same_op_2_apart":          pipe_case([(0, 3, 0), (2, 3, 0)], then=[(20, 0)], duplicates=1),
    "model_pipe_same_op_3_apart":          pipe_case([(0, 3, 0), (2, 3, 1), (3, 3, 0)],
                                                     then=[(20, 0), (20, 1)], duplicates=1),
    "model_pipe_same_op_4_apart":          pipe_case([(0, 3, 0), (3, 3, 1), (4, 3, 0)],
                                                     then=[(20, 0), (20, 1)], duplicates=1),
    "model_pipe_same_op_5_apart":          pipe_case([(0, 3, 1), (4, 3, 0), (5, 3, 1)],
                                                     then=[(20, 0), (20, 1)], duplicates=1),
    "model_pipe_stale_copy_write_back":    pipe_case([(0, 3, 0), (1, 3, 8), (2, 3, 0)], then=[(20, 0)],
                                                     duplicates=1, window_nacks=1),
    "model_pipe_track_completion":         pipe_case([(0, 3, 0), (1, 3, 1), (2, 20, 0), (3, 20, 0)],
                                                     duplicates=1, up_before=(0,)),
    "model_pipe_track_two_ops":            pipe_case([(0, 3, 0), (1, 3, 1), (2, 3, 0)], then=[(20, 0)],
                                                     duplicates=1),
    "model_pipe_window_moves_under_header": pipe_case([(0, 3, 4), (1, 20, 4), (2, 20, 8)], then=[(3, 8)],
                                                     window_nacks=0, up_before=(4,)),
}


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_model_cases(dut):
    """Every recorded model counterexample, each after its own reset."""
    inr = Inr(dut, watchdog=4_000_000)
    await inr.start(timeout=TIMEOUT, retention=4 * TIMEOUT)
    recorded = sorted(path.stem for path in CASES.glob("model_*.yaml"))
    missing = [name for name in recorded if name not in REPLAYS]
    assert not missing, f"cases without a replay: {missing}"
    failed = []
    for name in recorded:
        inr.log.info("case %s", name)
        try:
            await REPLAYS[name](Case(inr, name))
            await inr.finish()
        except AssertionError as error:
            inr.log.error("case %s: %s", name, error)
            failed.append(name)
    assert not failed, f"{len(failed)} of {len(recorded)} cases failed: {failed}"
