# ==============================================================================
# test_recovery.py : retransmission and recovery over lossy links
# ==============================================================================

import time

import cocotb
import numpy as np

from env import Inr, mask_of
from env.traffic import Link, TreeGroup
from model import (Counter, Direction, DType, FaultKind, NackReason, Opcode, State, retry_bound,
                   to_bytes)
from model.node import TIMER_LATE

# Fault kinds that report an abort
ABORT_FAULTS = (FaultKind.ABORT_TIMEOUT, FaultKind.ABORT_RECEIVED, FaultKind.POISON, FaultKind.TRUNCATED)

# Cycles for a one-beat packet to cross the engine
TRANSIT = 200

# Child outcomes that agree with the engine's end of an operation
CHILD_OUTCOMES = {"result": ("result",), "abort": ("abort", "stale")}


async def started(dut, timeout: int = 1024, retries: int = 3, **options) -> Inr:
    inr = Inr(dut, watchdog=3_000_000)
    await inr.start(timeout=timeout, retention=4 * timeout, **options)
    await inr.set_retries(retries)
    return inr


async def wait_until(inr: Inr, cycle: int):
    if cycle > inr.cycle:
        await inr.cycles(cycle - inr.cycle)


def opened_at(inr: Inr, gid: int, seq: int) -> int:
    """First accepted contribution of the latest operation of gid and seq."""
    for operation in reversed(inr.model.operations):
        if (operation.gid, operation.seq) == (gid, seq):
            return operation.opened
    raise AssertionError(f"group {gid} seq {seq} was never opened")


def sent(inr: Inr, opcode, gid: int, seq: int, direction=None) -> list:
    packets = inr.arrivals.get((opcode, gid, seq), [])
    return [packet for packet in packets if direction is None or packet.header.direction == direction]


def log_operation(inr: Inr, group: TreeGroup, seq: int):
    """What each child sent and heard, what the model made of its sends, and the egress packets."""
    for port in group.ports:
        child = group.children[port][seq]
        inr.log.info("group %d seq %d port %d: %s, events %s, accepted %s", group.gid, seq, port,
                     child.outcome, ", ".join(child.events),
                     [(transfer.start_cycle, transfer.outcome.action if transfer.outcome else None)
                      for transfer in child.sends])
    for opcode in Opcode:
        for packet in sent(inr, opcode, group.gid, seq):
            inr.log.info("group %d seq %d egress: %s", group.gid, seq, packet.describe())


# ------------------------------------------------------------------------------
# Loss and duplication
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_loss_recovery(dut):
    """2,000 operations over 32 groups with lost and repeated packets on every link."""
    timeout = 1024
    operations = 2000
    group_count = 32
    inr = await started(dut, timeout=timeout, retries=3)
    inr.log.info("seed %d", inr.seed)
    rng = inr.rng

    # Loss on both directions of every link
    ingress = Link(rng, contribution=0.01, result=0.01, duplicate=0.005)
    egress = Link(rng, contribution=0.01, result=0.01, duplicate=0.005)

    groups = []
    for index in range(group_count):
        gid = 300 + 7 * index
        root = index % 2 == 0
        children = [index, index + 32]
        if index % 4 == 1:
            children.append((index + 8) % 32)
        await inr.group_create(gid=gid, children=mask_of(children), parent_port=(index + 48) % 64,
                               root=root, dtype="int32" if index % 3 else "fp32", op="sum",
                               quota=8, rank=index)
        share = operations // group_count + (index < operations % group_count)
        groups.append(TreeGroup(inr, gid, range(share), count=1, ingress=ingress, egress=egress,
                                child_timeout=timeout, parent_delay=16,
                                parent_timeout=3 * timeout, parent_nack=0.005))

    wall = time.monotonic()
    first = inr.cycle
    for group in groups:
        group.start()
    limit = first + 200 * timeout
    while not all(group.finished() for group in groups) and inr.cycle < limit:
        await inr.cycles(256)
    await inr.cycles(TRANSIT)
    cycles = inr.cycle - first
    elapsed = time.monotonic() - wall
    for group in groups:
        group.stop()
    await inr.faults(timeout=200)

    # Outcome of every operation
    latest = {}
    for operation in inr.model.operations:
        latest[(operation.gid, operation.seq)] = operation
    reported = {(group, seq) for kind, group, seq, _, _ in inr.fault_log if kind in ABORT_FAULTS}
    completed, aborted, neither, stranded = 0, 0, [], []
    for group in groups:
        for seq in group.seqs:
            operation = latest.get((group.gid, seq))
            outcomes = {group.children[port][seq].outcome for port in group.ports}
            engine = None if operation is None else operation.outcome

            # A stale NACK ends a child's operation as an abort
            agreeing = CHILD_OUTCOMES.get(engine, ())
            lost = [port for port in group.ports if group.children[port][seq].outcome not in agreeing]
            for port in lost:
                child = group.children[port][seq].outcome or "no result, abort or stale NACK"
                stranded.append(f"group {group.gid} seq {seq} child {port}: {child}, engine "
                                f"{engine or 'never opened'}")
            if lost and engine in CHILD_OUTCOMES:
                log_operation(inr, group, seq)
            if engine == "result" and outcomes == {"result"}:
                completed += 1
                continue
            if engine == "abort" and operation.end_seen is not None \
                    and operation.end_seen <= operation.opened + retry_bound(timeout) \
                    and (group.gid, seq) in reported:
                aborted += 1
                continue
            state = "never opened" if operation is None else f"{operation.outcome}, end seen at " \
                f"{operation.end_seen}, opened at {operation.opened}"
            children = ", ".join(f"{port} {group.children[port][seq].outcome}" for port in group.ports)
            neither.append(f"group {group.gid} seq {seq}: {state}, children {children}")
            log_operation(inr, group, seq)

    total = sum(len(group.seqs) for group in groups)
    inr.log.info("%d operations: %d completed (%.2f%%), %d ended in a reported abort within %d cycles, "
                 "%d neither", total, completed, 100.0 * completed / total, aborted,
                 retry_bound(timeout), len(neither))
    inr.log.info("lost into the engine %s, lost out of it %s, duplicated %d and %d",
                 ingress.lost, egress.lost, ingress.duplicated, egress.duplicated)
    inr.log.info("parent replays %d, NACKs %d, retransmit requests %d",
                 sum(group.replays for group in groups), sum(group.nacks for group in groups),
                 sum(group.requests for group in groups))
    late = [(group.gid, seq, port) for group in groups for port in group.ports for seq in group.seqs
            if group.children[port][seq].retries > 3]
    inr.log.info("children resent on their own more than three times in %d operations%s", len(late),
                 f", first group {late[0][0]} seq {late[0][1]} child {late[0][2]}" if late else "")
    inr.log.info("%d cycles in %.1f s (%.0f cycles/s)", cycles, elapsed, cycles / elapsed)
    counters = await inr.read_counters()
    inr.log.info("replays sent %d, replays or resends dropped for want of a send context %d",
                 counters[Counter.REPLAYS], counters[Counter.SEND_DROPPED])
    for line in stranded[:20] + neither[:20]:
        inr.log.error(line)
    await inr.finish(drain=4 * timeout)
    assert total == operations
    assert not stranded, f"{len(stranded)} children ended otherwise than the engine, first {stranded[0]}"
    assert completed >= 0.995 * total, f"only {completed} of {total} operations completed"
    assert not neither, f"{len(neither)} operations neither completed nor reported an abort in time"


# ------------------------------------------------------------------------------
# Corner cases
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_resend_crosses_result(dut):
    """A child's resend meets the multicast, and the engine's resend meets the parent's RESULT."""
    timeout = 1024
    inr = await started(dut, timeout=timeout)
    rng = inr.np_rng
    data = {port: rng.integers(-1000, 1000, 1024).astype(np.int32) for port in (2, 18)}

    # Child resend while the multicast is held in the egress
    await inr.group_create(gid=40, children=mask_of([2, 18]), root=True, dtype="int32", quota=4)
    inr.hold_egress()
    await inr.contribute(port=2, gid=40, seq=0, data=data[2])
    await inr.contribute(port=18, gid=40, seq=0, data=data[18])
    await inr.cycles(TRANSIT)
    transfer = await inr.contribute(port=2, gid=40, seq=0, data=data[2])
    assert transfer.outcome.action == "duplicate"
    inr.hold_egress(False)
    await inr.wait_multicast(40, 0)
    await inr.cycles(TRANSIT)
    transfer = await inr.contribute(port=18, gid=40, seq=0, data=data[18])
    assert transfer.outcome.action == "replay"
    await inr.wait_replay(40, 0, 18)

    # Engine resend answered by a RESULT already on its way
    small = {port: np.arange(4, dtype=np.int32) + port for port in (3, 19)}
    await inr.group_create(gid=41, children=mask_of([3, 19]), parent_port=60, root=False, dtype="int32",
                           quota=4, rank=7)
    for port in (3, 19):
        await inr.contribute(port=port, gid=41, seq=0, data=small[port])
    partial = await inr.expect_up(41, 0)
    opened = opened_at(inr, 41, 0)
    await inr.wait_packet(lambda packet: len(sent(inr, Opcode.CONTRIBUTION, 41, 0)) >= 2,
                          timeout=timeout + TRANSIT, what="upward resend of group 41 seq 0")
    transfer = await inr.parent_result(41, 0, partial + 5)
    assert transfer.outcome.action == "stored"
    transfer = await inr.parent_result(41, 0, partial + 5)
    assert transfer.outcome.action == "unexpected"
    await inr.wait_multicast(41, 0)

    # No later retry or abort of either operation
    await wait_until(inr, opened + retry_bound(timeout) + TRANSIT)
    assert len(sent(inr, Opcode.CONTRIBUTION, 41, 0)) == 2
    assert not sent(inr, Opcode.ABORT, 41, 0) and not sent(inr, Opcode.ABORT, 40, 0)
    await inr.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_resend_waits_for_result(dut):
    """Upward resends held at the egress while the parent's RESULT is stored carry the partial or end discarded."""
    timeout = 4096
    inr = await started(dut, timeout=timeout)
    rng = inr.np_rng
    count = 1024
    parent = 58
    plans = [(44, "request, egress held"), (45, "timer, egress held"), (46, "request, egress slowed")]
    records = []

    for index, (gid, how) in enumerate(plans):
        children = [4 + index, 36 + index]
        await inr.group_create(gid=gid, children=mask_of(children), parent_port=parent, root=False,
                               dtype="int32", quota=2, rank=10 + index)
        data = {port: rng.integers(-1000, 1000, count).astype(np.int32) for port in children}
        for port in children:
            await inr.contribute(port=port, gid=gid, seq=0, data=data[port])
        partial = await inr.expect_up(gid, 0)
        opened = opened_at(inr, gid, 0)
        partial_packet = sent(inr, Opcode.CONTRIBUTION, gid, 0)[0]
        await inr.cycles(TRANSIT)

        # Start the resend, then let it wait for the egress
        if how.startswith("timer"):
            inr.hold_egress()
            await wait_until(inr, opened + timeout + TIMER_LATE + TRANSIT)
        elif how.endswith("held"):
            inr.hold_egress()
            transfer = await inr.parent_control(Opcode.RETX_REQUEST, gid, 0)
            assert transfer.outcome.action == "resend", transfer.outcome
            await inr.cycles(TRANSIT)
        else:
            inr.set_backpressure(0.02)
            transfer = await inr.parent_control(Opcode.RETX_REQUEST, gid, 0)
            assert transfer.outcome.action == "resend", transfer.outcome
            await inr.cycles(4 * TRANSIT)

        # The parent's RESULT is stored while the resend waits
        answer = (partial + 5).astype(np.int32)
        result = await inr.parent_result(gid, 0, answer, wait=False)
        await inr.cycles(TRANSIT)
        assert result.start_cycle is not None, f"{how}: RESULT not accepted while the resend waited"
        assert len(sent(inr, Opcode.CONTRIBUTION, gid, 0)) == 1, f"{how}: resend left before the RESULT"
        inr.hold_egress(False)
        await inr.wait_transfer(result)
        assert result.outcome.action == "stored", result.outcome
        multicast = await inr.wait_multicast(gid, 0)
        await inr.wait_packet(lambda packet: len(sent(inr, Opcode.CONTRIBUTION, gid, 0)) >= 2,
                              timeout=4 * TRANSIT, what=f"upward resend of group {gid}")
        await inr.cycles(TRANSIT)

        # The resend carries exactly the partial or ends discarded
        upward = sent(inr, Opcode.CONTRIBUTION, gid, 0)
        assert len(upward) == 2, f"{how}: {len(upward)} upward packets, expected the partial and one resend"
        resend = upward[1]
        header = resend.header
        assert (header.direction, header.rank, header.count, header.flags) == (Direction.UP, 10 + index, count, 0)
        assert resend.destination == parent and not resend.multicast
        if not resend.discard:
            assert resend.payload == partial_packet.payload, f"{how}: resend without discard and not the partial"
        records.append(f"{how}: {'discarded' if resend.discard else 'partial'}")

        # The children get the RESULT, and nothing aborts
        assert not multicast.discard, f"{how}: multicast discarded"
        assert multicast.destinations() == frozenset(children)
        assert multicast.payload == to_bytes(answer, DType.INT32), f"{how}: multicast is not the RESULT"
        assert not sent(inr, Opcode.ABORT, gid, 0), f"{how}: ABORT sent"
        assert inr.model.state_of(gid, 0) == State.RETAIN

    await inr.cycles(timeout)
    await inr.faults(timeout=200)
    poisoned = [record for record in inr.fault_log if record[0] in ABORT_FAULTS]
    assert not poisoned, f"abort or POISON fault records {poisoned}"
    for gid, _ in plans:
        assert not sent(inr, Opcode.ABORT, gid, 0), f"group {gid}: ABORT sent"
    inr.log.info("resends seen: %s", "; ".join(records))
    await inr.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_nack_after_abort(dut):
    """NACKs of every reason for aborted operations are dropped as unexpected."""
    inr = await started(dut)
    children = [5, 37]
    await inr.group_create(gid=50, children=mask_of(children), parent_port=62, root=False, dtype="int32",
                           quota=4, rank=2)
    data = np.arange(8, dtype=np.int32)

    # Aborted by the parent in UPWAIT
    for port in children:
        await inr.contribute(port=port, gid=50, seq=0, data=data)
    await inr.expect_up(50, 0)
    transfer = await inr.parent_control(Opcode.ABORT, 50, 0)
    assert transfer.outcome.action == "aborted"
    await inr.wait_abort(50, 0, Direction.DOWN)

    # Aborted by a child in COLLECT
    await inr.contribute(port=5, gid=50, seq=1, data=data)
    await inr.cycles(TRANSIT)
    await inr.child_abort(port=37, gid=50, seq=1)
    await inr.wait_abort(50, 1, Direction.UP)

    # Aborted by a stale NACK
    for port in children:
        await inr.contribute(port=port, gid=50, seq=2, data=data)
    await inr.expect_up(50, 2)
    transfer = await inr.parent_control(Opcode.NACK, 50, 2, NackReason.STALE)
    assert transfer.outcome.action == "aborted"
    await inr.wait_abort(50, 2, Direction.DOWN)

    for seq in (0, 1, 2):
        for reason in (NackReason.NO_SLOT, NackReason.WINDOW, NackReason.STALE):
            transfer = await inr.parent_control(Opcode.NACK, 50, seq, reason)
            assert transfer.outcome.action == "unexpected", \
                f"NACK {reason.name} for aborted seq {seq}: model says {transfer.outcome.action}"
    assert not sent(inr, Opcode.ABORT, 50, 2, Direction.UP), "a stale NACK aborted upward"
    await inr.finish()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_parent_retx_every_state(dut):
    """A RETX_REQUEST from the parent in every state of its operation."""
    inr = await started(dut, timeout=1 << 16)
    children = [6, 38]
    await inr.group_create(gid=60, children=mask_of(children), parent_port=61, root=False, dtype="int32",
                           quota=8, rank=4)
    data = np.arange(16, dtype=np.int32)

    async def request(seq, action):
        transfer = await inr.parent_control(Opcode.RETX_REQUEST, 60, seq)
        assert transfer.outcome.action == action, \
            f"seq {seq} in {inr.model.state_of(60, seq)}: model says {transfer.outcome.action}"
        await inr.cycles(TRANSIT)

    # IDLE, COLLECT, and past the window. Seq 0 stays in COLLECT, so the base stays at 0
    await request(7, "forward")
    await inr.contribute(port=6, gid=60, seq=0, data=data)
    await request(0, "unexpected")
    await request(8, "unexpected")

    # UPWAIT before and after the partial has left
    await inr.contribute(port=6, gid=60, seq=1, data=data)
    inr.hold_egress()
    await inr.contribute(port=38, gid=60, seq=1, data=data)
    await inr.cycles(TRANSIT)
    assert inr.model.state_of(60, 1) == State.UPWAIT
    await request(1, "unexpected")
    inr.hold_egress(False)
    partial = await inr.expect_up(60, 1)
    await inr.cycles(TRANSIT)
    await request(1, "resend")

    # RETAIN, ABORTED, RELEASED and older than the base
    await inr.parent_result(60, 1, partial)
    await inr.wait_multicast(60, 1)
    await request(1, "unexpected")
    await inr.contribute(port=6, gid=60, seq=2, data=data)
    await inr.cycles(TRANSIT)
    await inr.parent_control(Opcode.ABORT, 60, 2)
    await inr.wait_abort(60, 2)
    await request(2, "unexpected")
    for seq in (3, 4, 5):
        for port in children:
            await inr.contribute(port=port, gid=60, seq=seq, data=data)
        partial = await inr.expect_up(60, seq)
        await inr.parent_result(60, seq, partial)
        await inr.wait_multicast(60, seq)
    assert inr.model.state_of(60, 1) == State.RELEASED
    await request(1, "unexpected")
    await request(0xFFF0, "unexpected")

    # Downward packet at a root group
    await inr.group_create(gid=61, children=mask_of(children), root=True, quota=2)
    transfer = await inr.parent_control(Opcode.RETX_REQUEST, 61, 0)
    assert transfer.outcome.action == "dropped"
    await inr.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_retry_budget(dut):
    """The shared retry budget at RETRIES 0, 1 and 2, and the abort deadline that follows it."""
    timeout = 1024
    inr = await started(dut, timeout=timeout, retries=0)
    data = np.ones(4, np.int32)
    plans = {}

    async def run(retries, gid, root, complete_after):
        """Open with one child, add the other after complete_after retry steps, never answer."""
        await inr.group_create(gid=gid, children=mask_of([9, 41]), parent_port=57, root=root, dtype="int32",
                               quota=2, rank=1)
        await inr.contribute(port=9, gid=gid, seq=0, data=data)
        opened = opened_at(inr, gid, 0)
        if complete_after is not None:
            await wait_until(inr, opened + complete_after * timeout + 300)
            await inr.contribute(port=41, gid=gid, seq=0, data=data)
        plans[gid] = (retries, opened, complete_after)

    # RETRIES changes only while no operation is open
    phases = [(0, [(70, False, None), (71, False, 0)]),
              (1, [(72, False, None), (73, True, None)]),
              (2, [(74, False, 1), (75, True, None)])]
    for retries, runs in phases:
        await inr.set_retries(retries)
        for gid, root, complete_after in runs:
            await run(retries, gid, root, complete_after)
        await wait_until(inr, max(plans[gid][1] for gid, _, _ in runs) + retry_bound(timeout) + TRANSIT)

    for gid, (retries, opened, complete_after) in plans.items():
        requests = sent(inr, Opcode.RETX_REQUEST, gid, 0)
        resends = sent(inr, Opcode.CONTRIBUTION, gid, 0)[1:]
        aborts = sent(inr, Opcode.ABORT, gid, 0, Direction.DOWN)
        assert len(requests) + len(resends) == retries, \
            f"group {gid}: {len(requests)} requests and {len(resends)} resends with RETRIES {retries}"
        assert len(aborts) == 1, f"group {gid}: {len(aborts)} ABORT packets down"
        offset = aborts[0].start_cycle - opened
        assert 4 * timeout - 512 <= offset <= 4 * timeout + TRANSIT, \
            f"group {gid}: abort {offset} cycles after the first contribution"
    await inr.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_retry_while_freeing(dut):
    """A retry deadline meets the abort that frees its slot, and the slot's next owner keeps its own deadlines."""
    timeout = 1024
    inr = await started(dut, timeout=timeout)
    data = np.ones(2, np.int32)
    offsets = [timeout - 600, timeout - 400, timeout - 256, timeout - 128, timeout - 48, timeout]
    gids = [90 + index for index in range(len(offsets))]

    # One slot per group, and no shared pool
    assert await inr.group_create(gid=89, children=mask_of([63]), root=True,
                                  quota=512 - len(gids)) is not None
    for index, gid in enumerate(gids):
        await inr.group_create(gid=gid, children=mask_of([index, 32 + index]), root=True, dtype="int32",
                               quota=1)

    async def one(index, gid):
        await inr.contribute(port=index, gid=gid, seq=0, data=data)
        opened = opened_at(inr, gid, 0)
        await wait_until(inr, opened + offsets[index])
        await inr.child_abort(port=32 + index, gid=gid, seq=0)
        await inr.wait_abort(gid, 0)
        transfer = await inr.contribute(port=index, gid=gid, seq=1, data=data)
        assert transfer.outcome.action == "accepted", f"group {gid}: seq 1 {transfer.outcome.action}"
        await inr.wait_retransmit_request(gid, 1, timeout=timeout + TRANSIT)
        await inr.contribute(port=32 + index, gid=gid, seq=1, data=data)
        await inr.wait_multicast(gid, 1)
        return opened

    tasks = [cocotb.start_soon(one(index, gid)) for index, gid in enumerate(gids)]
    opened = [await task for task in tasks]
    await wait_until(inr, max(opened) + retry_bound(timeout) + TRANSIT)
    for gid in gids:
        assert len(sent(inr, Opcode.ABORT, gid, 0)) == 1, f"group {gid}: seq 0 aborted more than once"
        assert not sent(inr, Opcode.ABORT, gid, 1), f"group {gid}: seq 1 aborted"
        assert len(sent(inr, Opcode.RETX_REQUEST, gid, 1)) == 1
    fired = sum(bool(sent(inr, Opcode.RETX_REQUEST, gid, 0)) for gid in gids)
    inr.log.info("%d of %d retry deadlines fired before the abort", fired, len(gids))
    await inr.finish()
