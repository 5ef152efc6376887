# ==============================================================================
# test_backpressure.py : egress stalled past every send context
# ==============================================================================

import cocotb

from env import SLICES, Inr, mask_of, slice_of
from env.data import exact_values
from model import WAITING_SENDS, Counter, Direction, DType, Opcode, counter_address
from model.node import EVENT_SLACK

SEND_CONTEXTS  = 8
STALL_GROUPS   = [10, 11, 12, 13, 14, 15]
RETAIN_GROUP   = 16
NONROOT_GROUP  = 20
ABORT_GROUP    = 21
PARENT_PORT    = 63
COUNTS         = [24, 200, 1, 1024]
RETRY_SENDS    = 80

# Resend positions among the retry sends. The first two arrive with fewer than
# WAITING_SENDS waiting. The last two arrive past WAITING_SENDS + SEND_CONTEXTS,
# so they are dropped however the earlier ones were split between contexts
# and the queue.
RESENDS_KEPT   = (10, 40)
RESENDS_LOST   = (75, 78)


def root_children(index: int) -> list:
    """Two children per group on neighboring slices, so every egress port is used."""
    return [16 * (index % SLICES) + index, 16 * ((index + 1) % SLICES) + 8 + index]


def egress_valid(dut) -> list:
    return [int(getattr(dut, f"o_tx{index}_tvalid").value) for index in range(SLICES)]


async def egress_quiet(inr, cycles: int = 500):
    """Wait until no packet has left for the given number of cycles."""
    count = -1
    while count != len(inr.scoreboard.history):
        count = len(inr.scoreboard.history)
        await inr.cycles(cycles)


async def complete(inr, gid: int, seq: int, ports, count: int):
    """Every child's contribution to one operation, as (ingress, transfer)."""
    transfers = []
    for port in ports:
        data = exact_values(inr.np_rng, DType.FP32, count)
        transfers.append((slice_of(port), await inr.contribute(port, gid, seq, data, wait=False)))
    return transfers


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_egress_backpressure(dut):
    """TREADY low on every egress past the send contexts, then drained."""
    inr = Inr(dut)
    await inr.start()

    # Groups
    for index, gid in enumerate(STALL_GROUPS + [RETAIN_GROUP]):
        await inr.group_create(gid=gid, children=mask_of(root_children(index)), root=True,
                               dtype="fp32", op="sum", quota=8)
    nonroot_ports = [5, 37]
    await inr.group_create(gid=NONROOT_GROUP, children=mask_of(nonroot_ports), parent_port=PARENT_PORT,
                           root=False, dtype="fp32", op="sum", quota=8, rank=3)

    # One operation in RETAIN and one in UPWAIT before the stall
    retained_ports = root_children(len(STALL_GROUPS))
    retained = [exact_values(inr.np_rng, DType.FP32, 24) for _ in retained_ports]
    for port, data in zip(retained_ports, retained):
        await inr.contribute(port, RETAIN_GROUP, 0, data)
    await inr.wait_multicast(RETAIN_GROUP, 0)
    await complete(inr, NONROOT_GROUP, 0, nonroot_ports, 100)
    partial = await inr.expect_up(NONROOT_GROUP, 0)
    await inr.wait_idle()

    # Stall every egress port
    inr.set_backpressure(0.0)
    await inr.cycles(4)
    seen = len(inr.scoreboard.history)

    # More completions than send contexts, on all four ingresses. A child
    # never runs more than four operations ahead of the results it has seen.
    transfers = []
    for seq, count in enumerate(COUNTS):
        for index, gid in enumerate(STALL_GROUPS):
            transfers += await complete(inr, gid, seq, root_children(index), count)
    accepted = [0] * SLICES
    completions = 0
    for ingress, transfer in transfers:
        await inr.wait_transfer(transfer, timeout=5_000)
        accepted[ingress] += 1
        completions += transfer.outcome.action == "complete"
    assert all(accepted), f"packets taken per ingress {accepted}"
    assert completions > SEND_CONTEXTS, f"{completions} completions, not more than {SEND_CONTEXTS} contexts"
    await inr.cycles(200)
    assert len(inr.scoreboard.history) == seen, "a packet left an egress port with TREADY low"
    assert all(egress_valid(dut)), f"egress TVALID {egress_valid(dut)} with every context taken"

    # Replays and resends past the waiting limit, spaced so that the event
    # pipeline takes them in this order
    before = await inr.read(counter_address(Counter.SEND_DROPPED))
    for index in range(RETRY_SENDS):
        if index in RESENDS_KEPT + RESENDS_LOST:
            kind = "resend"
            transfer = await inr.parent_control(Opcode.RETX_REQUEST, NONROOT_GROUP, 0)
        else:
            kind = "replay"
            transfer = await inr.contribute(retained_ports[index % 2], RETAIN_GROUP, 0, retained[index % 2])
        assert transfer.outcome.action == kind, f"retry send {index}: {transfer.outcome}"
        await inr.cycles(EVENT_SLACK)
    await inr.cycles(200)
    assert len(inr.scoreboard.history) == seen, "a packet left an egress port with TREADY low"

    # Drops are counted as the requests arrive
    dropped = await inr.read(counter_address(Counter.SEND_DROPPED)) - before
    waiting = [expected for expected in inr.scoreboard.pending if expected.kind in ("replay", "resend")]
    assert len(waiting) == RETRY_SENDS, f"model expects {len(waiting)} retry sends"
    droppable = sum(expected.optional for expected in waiting)
    inr.log.info("%d of %d retry sends dropped, model allows %d", dropped, RETRY_SENDS, droppable)
    assert RETRY_SENDS - WAITING_SENDS - SEND_CONTEXTS <= dropped <= droppable, \
        f"SEND_DROPPED rose by {dropped} for {RETRY_SENDS} retry sends"

    # Drain
    inr.set_backpressure(1.0)
    await inr.wait_idle(timeout=20_000)
    await egress_quiet(inr)
    sent = [packet for packet in inr.scoreboard.history[seen:]
            if (packet.header.opcode, packet.header.group) in ((Opcode.RESULT, RETAIN_GROUP),
                                                               (Opcode.CONTRIBUTION, NONROOT_GROUP))]
    assert len(sent) == RETRY_SENDS - dropped, \
        f"{len(sent)} of {RETRY_SENDS} retry sends left the egress, SEND_DROPPED rose by {dropped}"
    resends = [packet for packet in sent if packet.header.group == NONROOT_GROUP]
    assert len(resends) == len(RESENDS_KEPT), f"{len(resends)} resends sent"

    # The model moves each missing one from its counter to SEND_DROPPED
    missing = [expected for expected in inr.scoreboard.pending if expected.kind in ("replay", "resend")]
    for expected in missing:
        assert expected.optional, f"{expected.describe()} missing with fewer than {WAITING_SENDS} waiting"
        inr.scoreboard.pending.remove(expected)
        expected.on_missing()
    assert not inr.scoreboard.pending, f"{len(inr.scoreboard.pending)} packets still missing after the drain"

    # The senders retry with contexts free
    inr.forget(Opcode.RESULT, RETAIN_GROUP, 0)
    replay = await inr.contribute(retained_ports[0], RETAIN_GROUP, 0, retained[0])
    assert replay.outcome.action == "replay", replay.outcome
    await inr.wait_replay(RETAIN_GROUP, 0, retained_ports[0])
    inr.forget(Opcode.CONTRIBUTION, NONROOT_GROUP, 0)
    resend = await inr.parent_control(Opcode.RETX_REQUEST, NONROOT_GROUP, 0)
    assert resend.outcome.action == "resend", resend.outcome
    await inr.expect_up(NONROOT_GROUP, 0)
    await inr.parent_result(NONROOT_GROUP, 0, partial)
    await inr.wait_multicast(NONROOT_GROUP, 0)
    await inr.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_abort_behind_stalled_sends(dut):
    """ABORTs raised while one, two and three multicasts wait on stalled egress ports."""
    inr = Inr(dut)
    await inr.start()
    stalled = STALL_GROUPS[:SLICES - 1]
    for index, gid in enumerate(stalled):
        await inr.group_create(gid=gid, children=mask_of(root_children(index)), root=True, quota=2)
    abort_ports = [6, 38]
    await inr.group_create(gid=ABORT_GROUP, children=mask_of(abort_ports), parent_port=PARENT_PORT, root=False,
                           quota=2, rank=4)

    for seq in range(len(stalled)):
        inr.hold_egress()
        seen = len(inr.scoreboard.history)
        for index, gid in enumerate(stalled[:seq + 1]):
            for _, transfer in await complete(inr, gid, seq, root_children(index), 256):
                await inr.wait_transfer(transfer)
        await inr.contribute(abort_ports[0], ABORT_GROUP, seq, exact_values(inr.np_rng, DType.FP32, 64))
        await inr.cycles(2 * EVENT_SLACK)
        transfer = await inr.child_abort(port=abort_ports[1], gid=ABORT_GROUP, seq=seq)
        assert transfer.outcome.action == "aborted", transfer.outcome
        await inr.cycles(200)
        assert len(inr.scoreboard.history) == seen, "a packet left an egress port with TREADY low"

        # Every multicast and both ABORTs once the ports open
        inr.hold_egress(False)
        for gid in stalled[:seq + 1]:
            await inr.wait_multicast(gid, seq)
        await inr.wait_abort(ABORT_GROUP, seq, Direction.DOWN)
        await inr.wait_abort(ABORT_GROUP, seq, Direction.UP)
        await inr.check_faults()
    await inr.finish()
