# ==============================================================================
# test_crowds.py : every source of one unit offering at once
# ==============================================================================

import cocotb

from env import SLICES, GroupTraffic, Inr, mask_of, slice_of
from env.data import exact_values
from model import (HEADER_BYTES, OUTSTANDING, Command, CommandStatus, Counter,
                   Direction, DType, GroupState, NackReason, Opcode, Reg,
                   counter_address, group_status_fields)
from model.node import COMMAND_LAG, HEADER_LAST, WORD_LANES
from test_meetings import (TRANSIT, Handshakes, port_on, reserve_all_but,
                           unjudged, values, write_latency)

# ==============================================================================
# Header wait with every ingress full
# ==============================================================================

# One-beat duplicates queued on each ingress, and the place of the timed
# contribution among those of its ingress
FLOOD_PACKETS  = 40
FLOOD_POSITION = 24

# Cycles from the timed contribution's first beat to the GRP_CMD write. From
# LATE_COMMAND_GAP on, the command reaches the event pipeline after the
# header's longest wait, so the contribution must be handled first.
COMMAND_GAPS     = list(range(16, 40))
LATE_COMMAND_GAP = HEADER_LAST - COMMAND_LAG + 1


async def started(dut, **options) -> Inr:
    inr = Inr(dut)
    await inr.start(**options)
    return inr


async def destroy_at(inr: Inr, gid: int, timed, gap: int, latency: int) -> tuple:
    """Write a destroy of the group gap cycles after the timed packet's first
    beat, and return the write's cycle and the GRP_STATUS word once done."""
    handshakes = Handshakes(inr)
    tasks = []

    def issue(cycle):
        if timed.start_cycle is not None and cycle == timed.start_cycle + gap - latency:
            inr.model.command_issued()
            tasks.append((cycle, cocotb.start_soon(inr.write(Reg.GRP_CMD, Command.DESTROY))))
            inr.cycle_hooks.remove(issue)
    inr.cycle_hooks.append(issue)
    while not tasks:
        await inr.edge
    issued, task = tasks[0]
    await task
    inr.cycle_hooks.remove(handshakes.sample)
    inr.model.command_done(issued, inr.cycle)
    while True:
        word = await inr.read(Reg.GRP_STATUS)
        if not word & 1:
            return handshakes.written, word


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_header_wait_ingresses_full(dut):
    """A destroy reaching the pipeline after a header's longest wait, with every ingress full, comes second."""
    inr = await started(dut)

    # Open operation whose duplicates keep every ingress full
    fillers = [port_on(index, 12) for index in range(SLICES)]
    await inr.group_create(gid=800, children=mask_of(fillers + [port_on(0, 13)]), root=True, dtype="int32",
                           quota=1)
    for port in fillers:
        await inr.contribute(port=port, gid=800, seq=0, data=values(port, 0))
    await inr.cycles(TRANSIT)

    trials = [(gap, index % SLICES) for index, gap in enumerate(COMMAND_GAPS + COMMAND_GAPS[::-1])]
    seen = []
    weak = []
    for index, (gap, ingress) in enumerate(trials):
        gid = 810 + index
        a, b = port_on(ingress, index), port_on((ingress + 2) % SLICES, index)
        await inr.group_create(gid=gid, children=mask_of([a, b]), root=True, dtype="int32", quota=1)
        latency = await write_latency(inr, Reg.GRP_ID, gid)

        # Duplicates on every ingress, the timed contribution among them
        flood = {}
        timed = None
        for slice_index, port in enumerate(fillers):
            flood[slice_index] = []
            for position in range(FLOOD_PACKETS):
                if slice_index == ingress and position == FLOOD_POSITION:
                    timed = unjudged(inr, ingress, inr.contribution_frame(a, gid, 0, values(a, 0)))
                frame = inr.contribution_frame(port, 800, 0, values(port, 0))
                flood[slice_index].append(inr.queue(slice_index, frame))
        written, word = await destroy_at(inr, gid, timed, gap, latency)
        _, status, _ = group_status_fields(word)
        assert status == CommandStatus.OK, f"destroy of group {gid} gave status {status}"
        for transfers in flood.values():
            for transfer in transfers:
                await inr.wait_transfer(transfer)
        await inr.wait_transfer(timed)
        await inr.cycles(TRANSIT)

        # A command that reached the pipeline after the header's longest wait comes second
        first = timed.start_cycle
        assert written - first == gap, f"GRP_CMD written {written - first} cycles after the packet, planned {gap}"
        command_first = bool(inr.arrivals.get((Opcode.NACK, gid, 0)))
        assert not command_first or gap < LATE_COMMAND_GAP, \
            f"destroy written {gap} cycles after a contribution's first beat on ingress {ingress} was handled " \
            f"first, so the header waited more than {HEADER_LAST} cycles"

        # Stimulus: the timed packet paced by the pipeline, every ingress busy through its wait
        before = flood[ingress][FLOOD_POSITION - 1].start_cycle
        if first - before < 2:
            weak.append(f"gap {gap}: taken {first - before} cycles after the packet ahead of it")
        short = [slice_index for slice_index, transfers in flood.items()
                 if transfers[-1].start_cycle <= first + HEADER_LAST]
        if short:
            weak.append(f"gap {gap}: ingresses {short} ran dry within {HEADER_LAST} cycles")

        # The model takes both in the order seen
        if not command_first:
            inr._on_start(timed, first)
        inr.model.advance(written)
        assert inr.model.destroy(gid, at=written + COMMAND_LAG) == CommandStatus.OK
        if command_first:
            inr._on_start(timed, first)
        inr._on_end(timed, timed.end_cycle)
        seen.append((gap, ingress, command_first))
        inr.log.info("destroy %d cycles after the first beat on ingress %d: %s first", gap, ingress,
                     "command" if command_first else "contribution")

        # The open operation still finishes, and a closed group answers stale
        transfer = await inr.contribute(port=b, gid=gid, seq=0, data=values(b, 0))
        if command_first:
            await inr.wait_nack(gid, 0, b, NackReason.STALE)
        else:
            assert transfer.outcome.action == "complete", transfer.outcome
            await inr.wait_multicast(gid, 0)
        await inr.cycles(TRANSIT)
        await inr.check_faults()

    ordered = [gap for gap, _, command_first in seen if not command_first]
    inr.log.info("contribution first at gaps %s", sorted(set(ordered)))
    assert not weak, f"{len(weak)} trials without every ingress full: " + "; ".join(weak[:4])
    await inr.finish()


# ==============================================================================
# Truncated packets ending on every ingress at once
# ==============================================================================

# Elements of a truncated contribution, and the bytes kept of a one-beat and
# of a five-beat cut
TRUNCATED_COUNT = 256
SHORT_CUT       = HEADER_BYTES + 64
LONG_CUT        = HEADER_BYTES + 568

# One-beat truncated contributions per ingress, back to back, and the
# duplicates queued behind them
SHORT_ROUNDS     = 4
TRAILING_HEADERS = 2

# Replays held at the egress, whose send-done reports go ahead of the slot
# events of the truncations that end as the egress opens, and the one-beat
# truncated contributions per ingress among them
HELD_REPLAYS    = 48
DRAINING_ROUNDS = 2


# The one-beat packets pad from two to eight words. With one count for all,
# the four ingresses pad into the same banks in turn, the crossbar staggers
# them, and their truncation events reach the slot unit one at a time.
def padded_count(ingress: int, round_index: int) -> int:
    return WORD_LANES * (2 + (3 * ingress + 5 * round_index) % 7)


# No latency is specified from a truncated packet's last beat to the free of
# its slot, so the freed slots are opened again this long after the burst
REOPEN_WAIT = 4 * TRANSIT


class Truncation:
    """One operation whose opening or completing contribution is cut short."""

    def __init__(self, inr: Inr, gid: int, ingress: int, number: int, root: bool, completing: bool,
                 count: int = TRUNCATED_COUNT):
        self.inr = inr
        self.gid = gid
        self.ingress = ingress
        self.a = port_on(ingress, number)
        self.b = port_on((ingress + 1) % SLICES, number)
        self.parent = port_on((ingress + 2) % SLICES, 15)
        self.root = root
        self.completing = completing
        rng = inr.np_rng
        self.data = {seq: {port: exact_values(rng, DType.INT32, count) for port in (self.a, self.b)}
                     for seq in (0, 1)}

    async def create(self):
        await self.inr.group_create(gid=self.gid, children=mask_of([self.a, self.b]), parent_port=self.parent,
                                    root=self.root, dtype="int32", quota=1, rank=self.gid % 64)

    async def prepare(self):
        if self.completing:
            await self.inr.contribute(port=self.b, gid=self.gid, seq=0, data=self.data[0][self.b])

    def frame(self, cut: int):
        full = self.inr.contribution_frame(self.a, self.gid, 0, self.data[0][self.a])
        return self.inr.truncated(full, cut)

    async def reopen(self):
        """The aborted operation answers its other child with ABORT, and the next one needs the freed slot."""
        inr = self.inr
        transfer = await inr.contribute(port=self.b, gid=self.gid, seq=0, data=self.data[0][self.b])
        assert transfer.outcome.action == "abort_to_sender", f"group {self.gid}: {transfer.outcome}"
        for port in (self.a, self.b):
            await inr.contribute(port=port, gid=self.gid, seq=1, data=self.data[1][port])

    async def complete(self):
        if not self.root:
            partial = await self.inr.expect_up(self.gid, 1)
            await self.inr.parent_result(self.gid, 1, partial)
        await self.inr.wait_multicast(self.gid, 1)


async def end_together(inr: Inr, cases: list, cut: int, trailing: int = 0) -> list:
    """Queue every case's truncated contribution at once, those of one ingress
    back to back, with trailing duplicates of group 990 behind them. Returns the
    last-beat cycles of the truncated packets by ingress."""
    transfers = {}
    for case in cases:
        transfers.setdefault(case.ingress, []).append(inr.queue(case.ingress, case.frame(cut)))
    extra = []
    for ingress in transfers:
        port = port_on(ingress, 14)
        for _ in range(trailing):
            extra.append(inr.queue(ingress, inr.contribution_frame(port, 990, 0, values(port, 0))))
    for transfer in [item for items in transfers.values() for item in items] + extra:
        await inr.wait_transfer(transfer)
    return {ingress: [transfer.end_cycle for transfer in items] for ingress, items in sorted(transfers.items())}


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_truncations_end_together(dut):
    """Truncated contributions end on all four ingresses in one cycle, one-beat ones back to back, then longer."""
    inr = await started(dut)
    short = [Truncation(inr, 900 + 4 * round_index + ingress, ingress, round_index, root=round_index != 1,
                        completing=False, count=padded_count(ingress, round_index))
             for round_index in range(SHORT_ROUNDS) for ingress in range(SLICES)]
    long = [Truncation(inr, 920 + ingress, ingress, 8 + ingress, root=ingress != 3, completing=ingress % 2 == 0)
            for ingress in range(SLICES)]
    draining = [Truncation(inr, 930 + 4 * round_index + ingress, ingress, 4 + round_index, root=True,
                           completing=False, count=padded_count(ingress, SHORT_ROUNDS + round_index))
                for round_index in range(DRAINING_ROUNDS) for ingress in range(SLICES)]
    cases = short + long + draining

    # Every slot reserved, so a slot that is not freed is not handed out again
    await reserve_all_but(inr, 999, len(cases) + 2)
    trailing = [port_on(ingress, 14) for ingress in range(SLICES)]
    await inr.group_create(gid=990, children=mask_of(trailing + [port_on(0, 13)]), root=True, dtype="int32",
                           quota=1)
    for port in trailing:
        await inr.contribute(port=port, gid=990, seq=0, data=values(port, 0))
    replayed = [port_on(ingress, 12) for ingress in range(SLICES)]
    await inr.group_create(gid=991, children=mask_of(replayed), root=True, dtype="int32", quota=1)
    for port in replayed:
        await inr.contribute(port=port, gid=991, seq=0, data=values(port, 0))
    await inr.wait_multicast(991, 0)
    for case in cases:
        await case.create()
    assert inr.model.unreserved() == 0

    # One-beat packets, four per ingress, the first four ending in one cycle
    ends = await end_together(inr, short, SHORT_CUT, TRAILING_HEADERS)
    inr.log.info("one-beat truncated packets ended at cycles %s", ends)
    firsts = {cycles[0] for cycles in ends.values()}
    assert len(firsts) == 1, f"first truncated packets ended at cycles {ends}, not in one cycle"
    await inr.wait_idle()
    await inr.cycles(REOPEN_WAIT)
    await inr.check_faults()

    # Five-beat packets ending in one cycle, two of them completing at the root
    for case in long:
        await case.prepare()
    await inr.cycles(TRANSIT)
    ends = await end_together(inr, long, LONG_CUT)
    inr.log.info("five-beat truncated packets ended at cycles %s", ends)
    assert len({cycles[0] for cycles in ends.values()}) == 1, f"five-beat packets ended at cycles {ends}"
    await inr.wait_idle()
    await inr.cycles(REOPEN_WAIT)
    await inr.check_faults()

    # One-beat packets ending as the egress opens on held replays
    inr.hold_egress()
    held = [inr.queue(slice_of(port), inr.contribution_frame(port, 991, 0, values(port, 0)))
            for _ in range(HELD_REPLAYS // SLICES) for port in replayed]
    for transfer in held:
        await inr.wait_transfer(transfer)
        assert transfer.outcome.action == "replay", transfer.outcome
    await inr.cycles(TRANSIT)
    inr.hold_egress(False)
    ends = await end_together(inr, draining, SHORT_CUT)
    inr.log.info("one-beat truncated packets ended at cycles %s, egress opened at cycle %d", ends,
                 inr.cycle)
    await inr.wait_idle()
    await inr.cycles(REOPEN_WAIT)
    await inr.check_faults()

    # Each truncation counted once, and every slot free again
    truncated = await inr.read(counter_address(Counter.TRUNCATED))
    assert truncated == len(cases), f"TRUNCATED is {truncated}, {len(cases)} packets were truncated"
    for case in cases:
        await case.reopen()
    await inr.cycles(TRANSIT)
    refused = [case.gid for case in cases if inr.arrivals.get((Opcode.NACK, case.gid, 1))]
    assert not refused, f"seq 1 NACKed in groups {refused}, so their truncated operations kept their slots"
    for case in cases:
        await case.complete()
    await inr.finish()


# ==============================================================================
# Replays reading back while merges fill every bank
# ==============================================================================

# Elements of every contribution, so each packet covers all 32 beats of its slot
FULL_COUNT = 1024

# Retained results that are replayed, and groups whose operations merge
# meanwhile, each with one child on every slice
REPLAYED_GROUPS = [930, 931]
MERGING_GROUPS  = [940, 941, 942]
MERGING_SEQS    = 4

# TREADY probability of every egress port while the merges run
MERGE_READY = 0.5


def slice_children(number: int) -> list:
    return [port_on(slice_index, number) for slice_index in range(SLICES)]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_replays_meet_merges(dut):
    """Duplicates of two retained results arrive between merges that keep every bank busy, egress throttled."""
    inr = await started(dut)
    rng = inr.np_rng
    replayed = {}
    for index, gid in enumerate(REPLAYED_GROUPS):
        dtype = DType.FP32 if index % 2 else DType.INT32
        await inr.group_create(gid=gid, children=mask_of(slice_children(index)), root=True,
                               dtype=dtype.name.lower(), quota=1)
        replayed[gid] = {port: exact_values(rng, dtype, FULL_COUNT) for port in slice_children(index)}
        for port, data in replayed[gid].items():
            await inr.contribute(port=port, gid=gid, seq=0, data=data)
        await inr.wait_multicast(gid, 0)
    merging = {}
    for index, gid in enumerate(MERGING_GROUPS):
        await inr.group_create(gid=gid, children=mask_of(slice_children(4 + index)), root=True, dtype="int32",
                               quota=MERGING_SEQS)
        merging[gid] = {seq: {port: exact_values(rng, DType.INT32, FULL_COUNT)
                              for port in slice_children(4 + index)}
                        for seq in range(MERGING_SEQS)}
    await inr.cycles(TRANSIT)

    # Each ingress alternates a merge and a duplicate, all queued at once
    inr.set_backpressure(MERGE_READY)
    merges, duplicates = [], []
    for slice_index in range(SLICES):
        turn = 0
        for seq in range(MERGING_SEQS):
            for index, gid in enumerate(MERGING_GROUPS):
                port = port_on(slice_index, 4 + index)
                frame = inr.contribution_frame(port, gid, seq, merging[gid][seq][port])
                merges.append(inr.queue(slice_index, frame))
                target = REPLAYED_GROUPS[turn % len(REPLAYED_GROUPS)]
                port = port_on(slice_index, turn % len(REPLAYED_GROUPS))
                frame = inr.contribution_frame(port, target, 0, replayed[target][port])
                duplicates.append((target, port, inr.queue(slice_index, frame)))
                turn += 1
    for transfer in merges + [transfer for _, _, transfer in duplicates]:
        await inr.wait_transfer(transfer)
    for transfer in merges:
        assert transfer.outcome.action in ("accepted", "complete"), transfer.outcome
    for gid, port, transfer in duplicates:
        assert transfer.outcome.action == "replay", transfer.outcome
    for gid in MERGING_GROUPS:
        for seq in range(MERGING_SEQS):
            await inr.wait_multicast(gid, seq, timeout=40_000)
    inr.set_backpressure(1.0)
    await inr.wait_idle(timeout=40_000)
    await inr.cycles(TRANSIT)

    # Stimulus: replays sent while merge beats were still arriving
    replays = [packet for gid in REPLAYED_GROUPS for packet in inr.arrivals.get((Opcode.RESULT, gid, 0), [])
               if not packet.multicast]
    last_merge = max(transfer.end_cycle for transfer in merges)
    during = sum(packet.start_cycle < last_merge for packet in replays)
    inr.log.info("%d replays, %d of them started before the last merge beat at cycle %d", len(replays), during,
                 last_merge)
    assert during >= len(duplicates) // 2, f"only {during} of {len(replays)} replays overlapped the merges"

    # One replay per duplicate, each equal to its multicast
    for gid in REPLAYED_GROUPS:
        multicast = next(packet for packet in inr.arrivals[(Opcode.RESULT, gid, 0)] if packet.multicast)
        for port in slice_children(REPLAYED_GROUPS.index(gid)):
            sent = sum(1 for other, source, _ in duplicates if (other, source) == (gid, port))
            got = [packet for packet in replays if packet.header.group == gid and packet.destination == port]
            assert len(got) == sent, f"group {gid}: {len(got)} replays to port {port}, {sent} duplicates sent"
            for packet in got:
                assert not packet.discard and packet.payload == multicast.payload, \
                    f"replay of group {gid} to port {port} at cycle {packet.start_cycle} differs from its result"
    await inr.finish()


# ==============================================================================
# Every event source at once, with the egress throttled
# ==============================================================================

# Timers short enough that deadlines fire while the traffic runs
CROWD_TIMEOUT   = 1024
CROWD_RETENTION = 4096

# Reduction groups with one child on every slice, and their operations
TRAFFIC_ROOT    = [950, 951, 952, 953]
TRAFFIC_NONROOT = [954, 955]
TRAFFIC_SEQS    = 56
TRAFFIC_COUNTS  = [8, 300, 1024, 64]
TRAFFIC_SPREAD  = 60

# Operations that one child opens and the other never joins, so that their
# retry and abort deadlines fire during the traffic
STALLED_GROUPS  = [960, 961]
STALLED_SEQS    = 3
STALLED_SPACING = 400

# Operations opened by a one-beat truncated contribution
TRUNCATED_GROUP   = 962
TRUNCATED_SEQS    = 4
TRUNCATED_SPACING = 500

# Group commands written while the traffic runs
COMMAND_ROUNDS  = 6
COMMAND_SPACING = 300

# TREADY probability of every egress port while the traffic runs
CROWD_READY = 0.6


class RepeatingTraffic(GroupTraffic):
    """Group traffic in which a child that has seen the result of s sends its
    contribution to s once more, ahead of its contribution to s + 4 on the
    same ingress, so that s is still retained when the repeat is decided."""

    def __init__(self, *args, **options):
        super().__init__(*args, **options)
        self.repeats = []

    async def _child(self, port: int, offsets):
        inr = self.inr
        for index, seq in enumerate(self.seqs):
            if index >= OUTSTANDING:
                done = self.seqs[index - OUTSTANDING]
                await inr.wait_multicast(self.gid, done, timeout=200_000)
                if port == self.ports[done % len(self.ports)]:
                    frame = inr.contribution_frame(port, self.gid, done, self.data[done][port])
                    self.repeats.append(inr.queue(slice_of(port), frame))
            if offsets[index]:
                await inr.cycles(offsets[index])
            self.transfers.append(await inr.contribute(port, self.gid, seq, self.data[seq][port], wait=False))


async def stalled_openings(inr: Inr, gid: int, port: int) -> list:
    transfers = []
    for seq in range(STALLED_SEQS):
        transfers.append(await inr.contribute(port=port, gid=gid, seq=seq, data=values(port, seq)))
        await inr.cycles(STALLED_SPACING)
    return transfers


async def truncated_openings(inr: Inr, port: int) -> list:
    transfers = []
    for seq in range(TRUNCATED_SEQS):
        await inr.cycles(TRUNCATED_SPACING)
        full = inr.contribution_frame(port, TRUNCATED_GROUP, seq, values(port, seq, TRUNCATED_COUNT))
        transfers.append(await inr.send(slice_of(port), inr.truncated(full, SHORT_CUT)))
    return transfers


async def command_rounds(inr: Inr, watched: int, first_gid: int):
    port = port_on(1, 11)
    for round_index in range(COMMAND_ROUNDS):
        await inr.cycles(COMMAND_SPACING)
        assert await inr.group_query(watched) == GroupState.ACTIVE
        gid = first_gid + round_index
        assert await inr.group_create(gid=gid, children=mask_of([port]), root=True, dtype="int32") == \
            CommandStatus.OK
        assert await inr.group_destroy(gid, wait_free=False) == CommandStatus.OK


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_every_source_at_once(dut):
    """Headers on four ingresses, send-dones, truncation and timer events and commands at once, egress throttled."""
    inr = await started(dut, timeout=CROWD_TIMEOUT, retention=CROWD_RETENTION)

    # Groups
    traffic = []
    for index, gid in enumerate(TRAFFIC_ROOT + TRAFFIC_NONROOT):
        root = gid in TRAFFIC_ROOT
        await inr.group_create(gid=gid, children=mask_of(slice_children(index)), root=root,
                               parent_port=port_on(index % SLICES, 15), dtype="fp32" if index % 2 else "int32",
                               quota=OUTSTANDING + 1, rank=index)
        traffic.append(RepeatingTraffic(inr, gid, range(TRAFFIC_SEQS), TRAFFIC_COUNTS, spread=TRAFFIC_SPREAD,
                                        parent_delay=40))
    stalled = []
    for index, gid in enumerate(STALLED_GROUPS):
        opener, silent = port_on(index, 6), port_on(index + 2, 7)
        await inr.group_create(gid=gid, children=mask_of([opener, silent]), parent_port=port_on(index + 1, 15),
                               root=index == 0, dtype="int32", quota=STALLED_SEQS, rank=7)
        stalled.append((gid, opener))
    truncating = port_on(0, 10)
    await inr.group_create(gid=TRUNCATED_GROUP, children=mask_of([truncating, port_on(2, 10)]), root=True,
                           dtype="int32", quota=TRUNCATED_SEQS)

    # Every source at once
    inr.set_backpressure(CROWD_READY)
    tasks = [cocotb.start_soon(group.run()) for group in traffic]
    openings = [cocotb.start_soon(stalled_openings(inr, gid, port)) for gid, port in stalled]
    truncations = cocotb.start_soon(truncated_openings(inr, truncating))
    commands = cocotb.start_soon(command_rounds(inr, TRAFFIC_ROOT[0], 970))
    for task in tasks:
        await task
    traffic_end = max(transfer.start_cycle for group in traffic for transfer in group.transfers)
    inr.set_backpressure(1.0)
    await commands
    for task in openings:
        await task
    truncated = await truncations
    for gid, _ in stalled:
        for seq in range(STALLED_SEQS):
            await inr.wait_abort(gid, seq, Direction.DOWN, timeout=4 * CROWD_TIMEOUT + 4 * TRANSIT)

    # Stimulus: timer packets and truncations while the traffic ran
    timed = [packet for gid, _ in stalled for seq in range(STALLED_SEQS)
             for opcode in (Opcode.RETX_REQUEST, Opcode.ABORT)
             for packet in inr.arrivals.get((opcode, gid, seq), [])]
    early = [packet for packet in timed if packet.start_cycle < traffic_end]
    inr.log.info("traffic until cycle %d, %d of %d timer packets before its end, truncations ended at %s, %d repeats",
                 traffic_end, len(early), len(timed), [transfer.end_cycle for transfer in truncated],
                 sum(len(group.repeats) for group in traffic))
    assert len(early) >= len(timed) // 2, f"only {len(early)} of {len(timed)} timer packets left during the traffic"
    assert all(transfer.end_cycle < traffic_end for transfer in truncated), "truncations ended after the traffic"
    await inr.finish()
