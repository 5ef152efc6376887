# ==============================================================================
# test_replay.py : replays waiting for a send context
# ==============================================================================

import cocotb
import numpy as np

from env import Inr, mask_of, slice_of
from env.data import exact_values
from env.memory import flip_top
from model import (NUMPY_TYPE, WAITING_SENDS, CommandStatus, Counter,
                   Direction, DType, FaultKind, Flag, Header, Opcode,
                   build_frame, to_bytes)
from model.node import EVENT_SLACK
from test_ecc import DOUBLE_DATA, MERGE_CYCLES, opening_slot

# Two per egress port
SEND_CONTEXTS = 8

# Cycles for a one-beat packet to cross the engine
TRANSIT = 200


async def started(dut, **options) -> Inr:
    inr = Inr(dut, watchdog=3_000_000)
    await inr.start(**options)
    return inr


async def retain(inr: Inr, gid: int, seq: int, data: dict):
    """Complete one operation at the root and wait until its result may be replayed."""
    for port, values in data.items():
        await inr.contribute(port=port, gid=gid, seq=seq, data=values)
    await inr.wait_multicast(gid, seq)
    await inr.cycles(TRANSIT)


def replays_to(inr: Inr, gid: int, seq: int, port: int) -> list:
    return [packet for packet in inr.arrivals.get((Opcode.RESULT, gid, seq), [])
            if not packet.multicast and packet.destination == port]


def replays_counted(inr: Inr, gid: int, seq: int, ports: list, repeats: int) -> list:
    """Replays of one operation to the ports, checked to number repeats at each port."""
    packets = []
    for port in ports:
        found = replays_to(inr, gid, seq, port)
        assert len(found) == repeats, \
            f"group {gid} seq {seq}: {len(found)} replays to port {port}, sent {repeats}"
        packets += found
    return packets


def counter_rise(before: list, after: list, counter: Counter) -> int:
    return after[counter] - before[counter]


def peak_unsent(transfers: list, packets: list) -> int:
    """Most duplicates decided whose replays had not yet left, at any one time.

    A duplicate counts as decided EVENT_SLACK cycles after its first beat.
    Above SEND_CONTEXTS, some of the replays must have waited in the
    pending-send queue.
    """
    accepted = sorted(transfer.start_cycle + EVENT_SLACK for transfer in transfers)
    left = sorted(packet.end_cycle for packet in packets)
    peak = 0
    for index, cycle in enumerate(accepted):
        peak = max(peak, index + 1 - sum(1 for end in left if end <= cycle))
    return peak


async def stalled_burst(inr: Inr, sends: list, action: str, stall: int, while_stalled=None,
                        drops_checked: bool = True) -> list:
    """Send a burst with every egress port held, then release the ports and drain.

    Each (port, frame) is queued at once on the port's ingress and must be
    taken as action. After stall cycles and while_stalled, no packet may have
    left, and with drops_checked no waiting send may have been dropped yet.
    Returns the counters read before the burst.
    """
    before = await inr.read_counters()
    inr.hold_egress()
    seen = len(inr.scoreboard.history)
    transfers = [inr.queue(slice_of(port), frame) for port, frame in sends]
    for transfer in transfers:
        await inr.wait_transfer(transfer)
        assert transfer.outcome.action == action, transfer.outcome
    await inr.cycles(stall)
    if while_stalled is not None:
        await while_stalled()
    assert len(inr.scoreboard.history) == seen, "a packet left an egress port with TREADY low"
    if drops_checked:
        held = await inr.read_counters()
        dropped = counter_rise(before, held, Counter.SEND_DROPPED)
        assert dropped == 0, f"{dropped} {action}s dropped with {len(sends)} waiting"

    # Drain
    inr.hold_egress(False)
    await inr.wait_idle(timeout=20_000)
    await inr.cycles(TRANSIT)
    return before


# ------------------------------------------------------------------------------
# Bursts below the waiting limit
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_replay_burst_stalled(dut):
    """Replays of duplicates to two retained results wait while every egress is stalled, then are all sent."""
    inr = await started(dut)
    rng = inr.np_rng

    # One group on a single slice in E4M3, one across the slices in FP32
    slice_ports = list(range(16, 32))
    spread_ports = [2, 7, 19, 25, 36, 44, 53, 60]
    await inr.group_create(gid=200, children=mask_of(slice_ports), root=True, dtype="e4m3", quota=2)
    await inr.group_create(gid=201, children=mask_of(spread_ports), root=True, dtype="fp32", quota=2)

    # Lanes 0 to 7 sum past 448 in E4M3, so the result saturates
    narrow = {}
    for port in slice_ports:
        values = exact_values(rng, DType.E4M3, 64).astype(np.float32)
        values[:4] = 448.0
        values[4:8] = -448.0
        narrow[port] = values.astype(NUMPY_TYPE[DType.E4M3])
    wide = {port: exact_values(rng, DType.FP32, 256) for port in spread_ports}
    await retain(inr, 200, 0, narrow)
    await retain(inr, 201, 0, wide)
    multicast = inr.arrivals[(Opcode.RESULT, 200, 0)][0]
    assert multicast.header.flags & Flag.SATURATED, f"E4M3 multicast flags {multicast.header.flags:#x}"

    # Two duplicates per child of the one-slice group and three per child of
    # the spread one, queued at once so that each ingress delivers them back
    # to back. The whole test sends fewer than WAITING_SENDS duplicates, so no
    # replay can ever find the limit reached.
    plan = [(200, port, narrow[port]) for _ in range(2) for port in slice_ports]
    plan += [(201, port, wide[port]) for _ in range(3) for port in spread_ports]
    assert len(plan) < WAITING_SENDS

    # Burst with the egress stalled
    sends = [(port, inr.contribution_frame(port, gid, 0, values)) for gid, port, values in plan]
    before = await stalled_burst(inr, sends, "replay", 2000)

    # Every replay arrives with the multicast's flags
    for gid, ports, repeats in ((200, slice_ports, 2), (201, spread_ports, 3)):
        for packet in replays_counted(inr, gid, 0, ports, repeats):
            assert packet.header.flags == inr.arrivals[(Opcode.RESULT, gid, 0)][0].header.flags
    after = await inr.read_counters()
    assert counter_rise(before, after, Counter.REPLAYS) == len(plan)
    assert counter_rise(before, after, Counter.SEND_DROPPED) == 0
    await inr.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_replay_burst_busy_ports(dut):
    """Duplicates arrive while other groups' multicasts hold the send contexts under backpressure."""
    inr = await started(dut)
    rng = inr.np_rng

    # Retained results on one slice and across the slices
    slice_ports = list(range(0, 12))
    spread_ports = [13, 20, 27, 34, 41, 50, 55, 62]
    await inr.group_create(gid=210, children=mask_of(slice_ports), root=True, dtype="int32", quota=2)
    await inr.group_create(gid=211, children=mask_of(spread_ports), root=True, dtype="fp32", quota=2)
    retained = {210: {port: exact_values(rng, DType.INT32, 256) for port in slice_ports},
                211: {port: exact_values(rng, DType.FP32, 256) for port in spread_ports}}
    for gid, data in retained.items():
        await retain(inr, gid, 0, data)

    # Eight groups whose 1,024-element multicasts keep the contexts busy
    busy = {}
    for index in range(8):
        gid = 220 + index
        ports = [16 * (index % 4) + 14, 16 * ((index + 1) % 4) + 15]
        await inr.group_create(gid=gid, children=mask_of(ports), root=True, dtype="fp32", quota=2)
        busy[gid] = {port: exact_values(rng, DType.FP32, 1024) for port in ports}

    # Two duplicates per child of 210 and three per child of 211, fewer than
    # WAITING_SENDS in the whole test, so no replay can find the limit reached
    plan = [(210, port) for _ in range(2) for port in slice_ports]
    plan += [(211, port) for _ in range(3) for port in spread_ports]
    assert len(plan) < WAITING_SENDS

    # Multicasts first on every ingress, then the duplicates behind them. With
    # TREADY high one cycle in five, the multicasts hold every context for
    # about 165 cycles and a replay holds one for about 45, while the
    # duplicates arrive every 9 cycles on each ingress.
    before = await inr.read_counters()
    inr.set_backpressure(0.2)
    for gid, data in busy.items():
        for port, values in data.items():
            inr.queue(slice_of(port), inr.contribution_frame(port, gid, 0, values))
    await inr.cycles(40)
    transfers = [inr.queue(slice_of(port), inr.contribution_frame(port, gid, 0, retained[gid][port]))
                 for gid, port in plan]
    for transfer in transfers:
        await inr.wait_transfer(transfer)
        assert transfer.outcome.action == "replay", transfer.outcome
    for gid in busy:
        await inr.wait_multicast(gid, 0, timeout=40_000)
    await inr.wait_idle(timeout=40_000)
    inr.set_backpressure(1.0)
    await inr.cycles(TRANSIT)

    # Every replay arrives
    after = await inr.read_counters()
    inr.log.info("REPLAYS rose by %d and SEND_DROPPED by %d for %d duplicates",
                 counter_rise(before, after, Counter.REPLAYS), counter_rise(before, after, Counter.SEND_DROPPED),
                 len(plan))
    packets = []
    for gid, ports, repeats in ((210, slice_ports, 2), (211, spread_ports, 3)):
        packets += replays_counted(inr, gid, 0, ports, repeats)
    peak = peak_unsent(transfers, packets)
    inr.log.info("at most %d replays decided and not yet sent at once", peak)
    assert peak > SEND_CONTEXTS, f"at most {peak} replays outstanding, so none had to wait"
    assert counter_rise(before, after, Counter.REPLAYS) == len(plan)
    assert counter_rise(before, after, Counter.SEND_DROPPED) == 0
    await inr.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_resend_burst_stalled(dut):
    """Upward resends for the parent's retransmit requests wait while every egress is stalled, then are all sent."""
    inr = await started(dut)
    rng = inr.np_rng
    parent = 63
    gids = [280 + index for index in range(20)]
    partials = {}
    for index, gid in enumerate(gids):
        ports = [index, 32 + index]
        await inr.group_create(gid=gid, children=mask_of(ports), parent_port=parent, root=False,
                               dtype="fp32", quota=1, rank=index)
        for port in ports:
            await inr.contribute(port=port, gid=gid, seq=0, data=exact_values(rng, DType.FP32, 64))
        partials[gid] = await inr.expect_up(gid, 0)
    await inr.cycles(TRANSIT)

    # Two requests per group, fewer than WAITING_SENDS resends in the whole
    # test even with each open operation counted once more for its timer
    requests = [gid for _ in range(2) for gid in gids]
    assert len(requests) + len(gids) < WAITING_SENDS
    sends = [(parent, inr.control_frame(Opcode.RETX_REQUEST, gid, 0, 0, Direction.DOWN)) for gid in requests]
    before = await stalled_burst(inr, sends, "resend", 2000)

    # Every resend arrives, then the parent's RESULT closes every operation
    for gid in gids:
        upward = inr.arrivals.get((Opcode.CONTRIBUTION, gid, 0), [])
        assert len(upward) == 3, f"group {gid}: {len(upward)} upward packets, expected the partial and 2 resends"
    after = await inr.read_counters()
    assert counter_rise(before, after, Counter.RESENDS) == len(requests)
    assert counter_rise(before, after, Counter.SEND_DROPPED) == 0
    for gid in gids:
        await inr.parent_result(gid, 0, partials[gid])
        await inr.wait_multicast(gid, 0)
    await inr.finish()


# ------------------------------------------------------------------------------
# Past the waiting limit
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_replay_waiting_limit(dut):
    """Eighty duplicates with every egress stalled, where the first replays wait and those past the limit are dropped."""
    inr = await started(dut)
    rng = inr.np_rng
    ports = [16 * slice_index + offset for slice_index in range(4) for offset in range(10)]
    await inr.group_create(gid=240, children=mask_of(ports), root=True, dtype="fp32", quota=2)
    data = {seq: {port: exact_values(rng, DType.FP32, 8) for port in ports} for seq in (0, 1)}
    for seq in (0, 1):
        await retain(inr, 240, seq, data[seq])

    # One duplicate per child and retained operation, each at its own time
    # and 32 cycles apart, so that the event pipeline takes them in this order
    order = [(seq, port) for seq in (0, 1) for port in ports]
    assert len(order) > WAITING_SENDS + SEND_CONTEXTS
    before = await inr.read_counters()
    inr.hold_egress()
    seen = len(inr.scoreboard.history)
    for seq, port in order:
        transfer = await inr.contribute(port=port, gid=240, seq=seq, data=data[seq][port])
        assert transfer.outcome.action == "replay", transfer.outcome
        await inr.cycles(32)
    await inr.cycles(TRANSIT)
    assert len(inr.scoreboard.history) == seen, "a packet left an egress port with TREADY low"

    # A replay past the limit is dropped and counted at once. Fewer than
    # WAITING_SENDS replays came before each of the first WAITING_SENDS, so
    # those were surely taken. A later one was taken only where a context was
    # still free, which the ports do not show, so only the count is checked.
    held = await inr.read_counters()
    dropped = counter_rise(before, held, Counter.SEND_DROPPED)
    inr.log.info("%d of %d replays dropped with the egress stalled", dropped, len(order))
    assert len(order) - WAITING_SENDS - SEND_CONTEXTS <= dropped <= len(order) - WAITING_SENDS, \
        f"{dropped} of {len(order)} replays dropped"

    # Drain
    inr.hold_egress(False)
    await inr.wait_idle(timeout=20_000)
    await inr.cycles(TRANSIT)
    sent = [key for key in order if replays_to(inr, 240, *key)]
    for key in sent:
        assert len(replays_to(inr, 240, *key)) == 1, f"replay of seq {key[0]} to port {key[1]} sent twice"
    missing = [key for key in order[:WAITING_SENDS] if key not in sent]
    assert not missing, f"replays among the first {WAITING_SENDS} never sent: {missing[:8]}"
    drained = await inr.read_counters()
    assert counter_rise(before, drained, Counter.SEND_DROPPED) == dropped
    assert counter_rise(before, drained, Counter.REPLAYS) == len(sent) == len(order) - dropped, \
        f"{len(sent)} replays arrived, REPLAYS rose by {counter_rise(before, drained, Counter.REPLAYS)}, " \
        f"{dropped} dropped of {len(order)}"
    inr.scoreboard.settle()

    # The senders of the dropped replays retry with the queue empty
    retried = [key for key in order if key not in sent]
    for seq, port in retried:
        transfer = await inr.contribute(port=port, gid=240, seq=seq, data=data[seq][port])
        assert transfer.outcome.action == "replay", transfer.outcome
    await inr.wait_idle(timeout=20_000)
    await inr.cycles(TRANSIT)
    for key in retried:
        assert len(replays_to(inr, 240, *key)) == 1, f"retry of seq {key[0]} from port {key[1]} not answered"
    after = await inr.read_counters()
    assert counter_rise(before, after, Counter.REPLAYS) == len(order)
    assert counter_rise(before, after, Counter.SEND_DROPPED) == len(retried)
    await inr.finish()


# ------------------------------------------------------------------------------
# Memory error in a result whose replay waits
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_replay_waits_on_poisoned_result(dut):
    """A double-bit error in a retained result while its replay waits discards the replay."""
    inr = await started(dut)
    rng = inr.np_rng
    ports = [4, 20]
    filler_ports = [16 * slice_index + offset for slice_index in range(4) for offset in (10, 11, 12)]
    await inr.group_create(gid=250, children=mask_of(ports), root=True, quota=2)
    await inr.group_create(gid=251, children=mask_of(filler_ports), root=True, quota=2)
    data = {port: exact_values(rng, DType.FP32, 100) for port in ports}
    slot = await opening_slot(inr, ports[0], 250, 0, data[ports[0]])
    await inr.contribute(port=ports[1], gid=250, seq=0, data=data[ports[1]])
    await inr.wait_multicast(250, 0)
    filler = {port: exact_values(rng, DType.FP32, 256) for port in filler_ports}
    await retain(inr, 251, 0, filler)

    # Three replays per egress slice take every send context and stall
    inr.hold_egress()
    for port in filler_ports:
        transfer = await inr.contribute(port=port, gid=251, seq=0, data=filler[port])
        assert transfer.outcome.action == "replay"
    await inr.cycles(TRANSIT)

    # The replay finds no context and waits, and the error lands before it reads the slot
    inr.model.poison_input(250, 0)
    transfer = await inr.contribute(port=ports[0], gid=250, seq=0, data=data[ports[0]])
    assert transfer.outcome.action == "replay"
    await inr.cycles(TRANSIT)
    flip_top(dut, slot, 1, *DOUBLE_DATA)
    await inr.cycles(64)
    inr.hold_egress(False)
    replay = await inr.wait_replay(250, 0, ports[0])
    assert replay.discard, "replay that read a poisoned word sent without the discard flag"
    inr.model.memory_error(250, 0)
    await inr.cycles(MERGE_CYCLES)

    # Later duplicates get ABORT
    for port in ports:
        transfer = await inr.contribute(port=port, gid=250, seq=0, data=data[port])
        assert transfer.outcome.fault == FaultKind.POISONED_RETAIN, transfer.outcome
        await inr.wait_abort(250, 0, Direction.DOWN, port=port)
    await inr.check_faults()
    await inr.finish()


# ------------------------------------------------------------------------------
# Group destroyed while its replays wait
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_destroy_with_replays_waiting(dut):
    """Replays wait through the destroy, the release of their slots and the closed period, then leave intact."""
    timeout = 1024
    inr = await started(dut, timeout=timeout, retention=4 * timeout)
    rng = inr.np_rng
    ports = [6, 22, 38, 54]
    await inr.group_create(gid=270, children=mask_of(ports), root=True, dtype="int32", quota=2)
    data = {seq: {port: exact_values(rng, DType.INT32, 300) for port in ports} for seq in (0, 1)}
    for seq in (0, 1):
        await retain(inr, 270, seq, data[seq])

    # Three duplicates per child and operation, fewer than WAITING_SENDS
    plan = [(seq, port) for _ in range(3) for seq in (0, 1) for port in ports]
    assert len(plan) < WAITING_SENDS

    # Retention ends, the closed period runs and the group is freed, all with the egress stalled
    async def destroy():
        assert await inr.group_destroy(gid=270, wait_free=False) == CommandStatus.OK
        await inr.group_destroy_wait(270)

    sends = [(port, inr.contribution_frame(port, 270, seq, data[seq][port])) for seq, port in plan]
    before = await stalled_burst(inr, sends, "replay", TRANSIT, while_stalled=destroy, drops_checked=False)

    # Every replay still carries its result
    after = await inr.read_counters()
    inr.log.info("REPLAYS rose by %d and SEND_DROPPED by %d for %d duplicates",
                 counter_rise(before, after, Counter.REPLAYS), counter_rise(before, after, Counter.SEND_DROPPED),
                 len(plan))
    for seq in (0, 1):
        replays_counted(inr, 270, seq, ports, 3)
    assert counter_rise(before, after, Counter.REPLAYS) == len(plan)
    assert counter_rise(before, after, Counter.SEND_DROPPED) == 0

    # The group comes back at sequence 0
    for seq in (0, 1):
        inr.forget(Opcode.RESULT, 270, seq)
    assert await inr.group_create(gid=270, children=mask_of(ports), root=True, dtype="int32",
                                  quota=2) == CommandStatus.OK
    fresh = {port: exact_values(rng, DType.INT32, 300) for port in ports}
    await retain(inr, 270, 0, fresh)
    await inr.finish()


# ------------------------------------------------------------------------------
# Retransmission crossing the parent's result
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_duplicate_crosses_parent_result(dut):
    """Below the root, a child's retransmission meets the parent's RESULT at offsets around it."""
    inr = await started(dut)
    rng = inr.np_rng
    children = [8, 40]
    parent = 61
    await inr.group_create(gid=260, children=mask_of(children), parent_port=parent, root=False,
                           dtype="fp32", quota=8, rank=2)

    # Offset of the duplicate's first beat from the RESULT's, in cycles
    offsets = [-8, -2, -1, 0, 1, 2, 8, 40, 100, 160, 240, 400]
    outcomes = {}
    for seq, offset in enumerate(offsets):
        data = {port: exact_values(rng, DType.FP32, 200) for port in children}
        for port in children:
            await inr.contribute(port=port, gid=260, seq=seq, data=data[port])
        partial = await inr.expect_up(260, seq)
        header = Header(opcode=Opcode.RESULT, dtype=DType.FP32, operator=inr.config_of(260).operator,
                        direction=Direction.DOWN, group=260, seq=seq, rank=0, count=len(partial))
        result = build_frame(header, to_bytes(partial, DType.FP32))
        duplicate = inr.contribution_frame(children[0], 260, seq, data[children[0]])
        transfers = await inr.send_apart([(0, slice_of(parent), result),
                                           (offset, slice_of(children[0]), duplicate)])
        assert transfers[0].outcome.action == "stored", transfers[0].outcome
        outcomes[offset] = transfers[1].outcome.action
        await inr.wait_multicast(260, seq)
        await inr.cycles(TRANSIT)

        # The other child retries after the multicast and gets a replay
        transfer = await inr.contribute(port=children[1], gid=260, seq=seq, data=data[children[1]])
        assert transfer.outcome.action == "replay", transfer.outcome
        await inr.wait_replay(260, seq, children[1])
        assert not inr.arrivals.get((Opcode.ABORT, 260, seq)), f"seq {seq} aborted"
    inr.log.info("duplicate outcomes by offset: %s", outcomes)
    assert "duplicate" in outcomes.values() and "replay" in outcomes.values(), outcomes
    await inr.finish()
