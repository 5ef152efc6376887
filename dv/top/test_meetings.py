# ==============================================================================
# test_meetings.py : requests that meet on one operation or resource
# ==============================================================================

import copy
import itertools

import cocotb
import numpy as np
from cocotb.triggers import Event

from env import SLICE_PORTS, Inr, Transfer, mask_of, packet_filter, slice_of
from env.inr import COMMAND_TIMEOUT
from env.memory import data_bit, flip_top, read_top
from model import (DTYPE_NAMES, OPERATOR_NAMES, Command, CommandStatus,
                   Counter, Direction, FaultKind, GroupConfig, Header,
                   NackReason, Opcode, Reg, SLOT_VISIT_PERIOD, SLOTS,
                   TIMER_LATE, build_frame, counter_address, group_config_word,
                   group_status_fields)

# Cycles for a one-beat packet to cross the engine
TRANSIT = 200

# INT32 elements per contribution, one beat with the header
COUNT = 8

# Cycles for a one-beat header to pass the event pipeline
OPEN_WAIT = 64

# Ingress pairs of the meetings
PAIRS = [(0, 1), (1, 2), (2, 3), (3, 0)]

# Bound taken for the "few cycles" from a release event to a slot free for allocation
RELEASE_LIMIT = 32

# The truncated contribution is cut inside its fifth beat and stalls after two
TRUNCATED_BYTES = 600
STALL_BEATS     = 2

# Cycles from a packet's first beat to the GRP_CMD write that follows it.
# From ORDERED_GAP on, the packet must be handled before the command.
COMMAND_GAPS = [1, 2, 3, 4, 5, 9, 17, 33]
ORDERED_GAP  = 3

# Timers of the retention test, and the gap between the results of seq 0 and seq 4
REUSE_TIMEOUT   = 1024
REUSE_RETENTION = 4096
REUSE_DELAY     = 1500

# CRC errors per ingress, all of them within the fault queue
HEADER_ERROR_BURST = 12

# Duplicates per ingress in each burst of the counter test
DUPLICATE_BURST = 48

# Mismatched contributions per ingress in each burst of the fault queue test,
# and the bursts. A burst stays below the 64 records of the queue.
MISMATCH_BURST  = 15
MISMATCH_ROUNDS = 5


def values(port: int, seq: int, count: int = COUNT) -> np.ndarray:
    return (np.arange(count, dtype=np.int32) + 1) * (port + 1) + seq


def port_on(slice_index: int, offset: int) -> int:
    return slice_index * SLICE_PORTS + offset % SLICE_PORTS


async def started(dut) -> Inr:
    inr = Inr(dut)
    await inr.start()
    return inr


async def reserve_all_but(inr: Inr, gid: int, slots: int):
    """A group that reserves every slot but the given number."""
    port = port_on(3, 15)
    assert await inr.group_create(gid=gid, children=mask_of([port]), root=True,
                                  quota=SLOTS - slots) == CommandStatus.OK


# ==============================================================================
# Meetings decided by the ports
# ==============================================================================
#
# meet() sends packets whose first beats are accepted a planned number of
# cycles apart and holds back the model's decisions. Once their packets have
# left, it plays each allowed order on a copy of the model, keeps the first
# order whose packets are exactly those seen at the egress, and hands the
# packets to the model in that order. A design that lets a packet miss the
# effect of the one handled before it sends packets of no serial order.
#
# The model takes the packets about TRANSIT cycles after the design, so
# meet() is used only where no deadline can fire in that time.


def model_copy(inr: Inr):
    listeners = inr.model.listeners
    inr.model.listeners = []
    try:
        probe = copy.deepcopy(inr.model)
    finally:
        inr.model.listeners = listeners
    return probe


def expected_in_order(inr: Inr, frames: list, order) -> list:
    probe = model_copy(inr)
    emitted = []
    probe.listeners.append(emitted.append)
    for index in order:
        probe.receive(frames[index], now=inr.cycle)
    return [expected for expected in emitted if not expected.optional]


def pair_off(expected: list, seen: list, fits) -> tuple:
    """Match each expected item to the first seen item that fits it, and
    return the expected items left unmatched and the seen items left over."""
    left = list(seen)
    missing = []
    for wanted in expected:
        match = next((found for found in left if fits(wanted, found)), None)
        if match is None:
            missing.append(wanted)
        else:
            left.remove(match)
    return missing, left


def same_packets(expected: list, seen: list) -> bool:
    missing, extra = pair_off(expected, seen, lambda wanted, packet: wanted.fits(packet))
    return not missing and not extra


async def meet(inr: Inr, plan: list, orders=None, name: str = "") -> tuple:
    """Send (offset, ingress, frame) and return the order taken and the orders that fit."""
    frames = [frame for _, _, frame in plan]
    if orders is None:
        orders = list(itertools.permutations(range(len(plan))))

    # Sends without model decisions
    transfers = []
    for _, ingress, frame in plan:
        transfer = Transfer(frame, on_end=lambda done, cycle: done.finished.set(), hold_first=True)
        transfer.finished = Event()
        transfer.outcome = None
        inr.sources[ingress].send(transfer)
        transfers.append(transfer)
    start = inr.cycle + 4 - min(0, min(offset for offset, _, _ in plan))

    def release(cycle):
        for (offset, _, _), transfer in zip(plan, transfers):
            if cycle == start + offset - 1:
                transfer.hold_first = False
    inr.cycle_hooks.append(release)
    for transfer in transfers:
        await inr.wait_transfer(transfer)
    inr.cycle_hooks.remove(release)
    first = transfers[0].start_cycle - plan[0][0]
    spacing = [transfer.start_cycle - first for transfer in transfers]
    planned = [offset for offset, _, _ in plan]
    assert spacing == planned, f"{name}: first beats accepted at {spacing}, planned {planned}"

    # Order whose packets left
    await inr.cycles(TRANSIT)
    groups = {Header.decode(frame.header_bytes()).group for frame in frames}
    seen = [packet for packet in inr.scoreboard.unmatched if packet.header.group in groups]
    fitting = [order for order in orders if same_packets(expected_in_order(inr, frames, order), seen)]
    if not fitting:
        described = "; ".join(packet.describe() for packet in seen) or "none"
        for order in orders:
            wanted = "; ".join(expected.describe() for expected in expected_in_order(inr, frames, order))
            inr.log.error("%s: order %s would send %s", name, order, wanted or "nothing")
        raise AssertionError(f"{name}: packets sent fit no allowed order of {len(orders)}: {described}")

    # Model decisions in that order
    order = fitting[0]
    for index in order:
        inr._on_start(transfers[index], transfers[index].start_cycle)
    for index in order:
        inr._on_end(transfers[index], transfers[index].end_cycle)
    return order, fitting


# ==============================================================================
# Two headers of one operation in one cycle
# ==============================================================================


def meeting_frames(inr: Inr, case: str, gid: int, ports: dict) -> list:
    """(port, frame) pairs of a case, sent with their first beats in one cycle."""
    a, b, parent = ports["a"], ports["b"], ports["p"]
    if case in ("open", "duplicate"):
        return [(port, inr.contribution_frame(port, gid, 0, values(port, 0))) for port in (a, b)]
    if case in ("abort_complete_root", "abort_complete"):
        return [(a, inr.control_frame(Opcode.ABORT, gid, 0, a, Direction.UP)),
                (b, inr.contribution_frame(b, gid, 0, values(b, 0)))]
    if case == "child_parent_abort":
        return [(b, inr.control_frame(Opcode.ABORT, gid, 0, b, Direction.UP)),
                (parent, inr.control_frame(Opcode.ABORT, gid, 0, 0, Direction.DOWN))]
    raise ValueError(case)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_headers_meet_in_one_cycle(dut):
    """Two headers of one operation from two ingresses in one cycle, with the arbiter last on either ingress."""
    inr = await started(dut)
    cases = ["open", "duplicate", "abort_complete_root", "abort_complete", "child_parent_abort"]
    ordered = cases[2:]
    trials = [(case, pair, "a") for case in cases for pair in PAIRS[::2]]
    trials += [(case, pair, "b") for case in ordered for pair in PAIRS[1::2]]
    await reserve_all_but(inr, 999, len(trials) + 2)

    # A group whose duplicates move the arbiter to the ingress given
    pointers = [port_on(index, 14) for index in range(4)]
    await inr.group_create(gid=998, children=mask_of(pointers + [port_on(0, 13)]), root=True, dtype="int32",
                           quota=1)
    for port in pointers:
        await inr.contribute(port=port, gid=998, seq=0, data=values(port, 0))

    # Every group first, so that each has its own slot and the pool is empty
    setups = []
    for index, (case, (first, second), primed) in enumerate(trials):
        gid = 100 + index
        third = ({0, 1, 2, 3} - {first, second}).pop()
        ports = dict(a=port_on(first, index), b=port_on(second, index + 5), p=port_on(third, index + 9))
        root = case in ("open", "duplicate", "abort_complete_root")
        await inr.group_create(gid=gid, children=mask_of([ports["a"], ports["b"]]), parent_port=ports["p"],
                               root=root, dtype="int32", quota=1, rank=index % 64)
        setups.append((case, first, second, primed, gid, ports))
    four = [port_on(index, 2 + index) for index in range(4)]
    await inr.group_create(gid=200, children=mask_of(four), root=True, dtype="int32", quota=1)
    assert inr.model.unreserved() == 0

    seen = {}
    for case, first, second, primed, gid, ports in setups:

        # Child a has opened the operation, except in the opening case
        if case != "open":
            await inr.contribute(port=ports["a"], gid=gid, seq=0, data=values(ports["a"], 0))
            await inr.cycles(OPEN_WAIT)

        # Last header through the arbiter from the primed child's ingress
        primer = pointers[first if primed == "a" else second]
        await inr.contribute(port=primer, gid=998, seq=0, data=values(primer, 0))
        await inr.cycles(OPEN_WAIT)

        sent = meeting_frames(inr, case, gid, ports)
        names = {port: name for name, port in ports.items()}
        plan = [(0, slice_of(port), frame) for port, frame in sent]
        order, fitting = await meet(inr, plan, name=f"{case} on ingresses {first} and {second}")
        taken = "either" if len(fitting) > 1 else " then ".join(names[sent[index][0]] for index in order)
        seen.setdefault(case, []).append(f"ingresses {first} and {second} after {primed}: {taken}")
        if len(fitting) == 1:
            seen.setdefault((case, "orders"), set()).add(order)

    # Four children open one operation in one cycle
    plan = [(0, slice_of(port), inr.contribution_frame(port, 200, 0, values(port, 0))) for port in four]
    await meet(inr, plan, name="four children open")
    await inr.wait_multicast(200, 0)

    for case in cases:
        inr.log.info("%s: %s", case, "; ".join(seen[case]))
    for case in ordered:
        assert len(seen[(case, "orders")]) == 2, f"{case}: one order only, {seen[case]}"
    await inr.finish()


# ==============================================================================
# Slot release meets an opening contribution
# ==============================================================================


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_release_meets_allocation(dut):
    """A child's ABORT frees the only slot while another contribution opens the next operation."""
    inr = await started(dut)
    offsets = [-2, -1, 0, 1, 2, 3, 4, 6, 8, 12, 16, 24, RELEASE_LIMIT]
    await reserve_all_but(inr, 999, len(offsets))
    trials = []
    for index, offset in enumerate(offsets):
        gid = 300 + index
        a, b = port_on(index % 4, index), port_on((index + 1) % 4, index + 7)
        await inr.group_create(gid=gid, children=mask_of([a, b]), root=True, dtype="int32", quota=1)
        trials.append((offset, gid, a, b))
    assert inr.model.unreserved() == 0
    outcomes = []

    for offset, gid, a, b in trials:
        await inr.contribute(port=a, gid=gid, seq=0, data=values(a, 0))
        await inr.cycles(TRANSIT)

        # Release first, allocation first, or either inside the window
        plan = [(0, slice_of(b), inr.control_frame(Opcode.ABORT, gid, 0, b, Direction.UP)),
                (offset, slice_of(a), inr.contribution_frame(a, gid, 1, values(a, 1)))]
        if offset < 0:
            orders = [(1, 0)]
        elif offset >= RELEASE_LIMIT:
            orders = [(0, 1)]
        else:
            orders = [(0, 1), (1, 0)]
        order, _ = await meet(inr, plan, orders, name=f"release at offset {offset}")
        granted = order == (0, 1)
        outcomes.append(granted)
        inr.log.info("offset %d: %s", offset, "slot" if granted else "no-slot NACK")

        # A NACKed child retries, then the operation completes
        if not granted:
            transfer = await inr.contribute(port=a, gid=gid, seq=1, data=values(a, 1))
            assert transfer.outcome.action == "accepted", f"offset {offset}: retry {transfer.outcome.action}"
        await inr.contribute(port=b, gid=gid, seq=1, data=values(b, 1))
        await inr.wait_multicast(gid, 1)

    # Once granted at an offset, granted at every later one
    first = outcomes.index(True)
    granted_at = [offset for offset, granted in zip(offsets, outcomes) if granted]
    assert all(outcomes[first:]), f"slot granted at offsets {granted_at} only"
    await inr.finish()


# ==============================================================================
# Truncation event meets a reallocated slot
# ==============================================================================


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_truncation_meets_reallocation(dut):
    """A truncated contribution stalls while its operation aborts and the slot opens the next one."""
    inr = await started(dut)
    a, b = port_on(0, 6), port_on(2, 11)
    await reserve_all_but(inr, 999, 1)
    await inr.group_create(gid=80, children=mask_of([a, b]), root=True, dtype="int32", quota=1)
    full = inr.contribution_frame(a, 80, 0, np.arange(1024, dtype=np.int32))
    short = inr.truncated(full, TRUNCATED_BYTES)

    # The model sees a whole packet, because it decides truncation at the header
    def opened(transfer, cycle):
        transfer.outcome = inr.model.receive(full, now=cycle)

    def ended(transfer, cycle):
        inr.model.payload_arrived(transfer.outcome, transfer.accept_cycles)
        transfer.finished.set()
    transfer = Transfer(short, on_start=opened, on_end=ended)
    transfer.finished = Event()
    inr.sources[slice_of(a)].send(transfer)
    await inr.stall_after(slice_of(a), transfer, STALL_BEATS)
    assert transfer.outcome.action == "accepted", transfer.outcome

    # Abort, then the freed slot opens seq 1
    await inr.child_abort(port=b, gid=80, seq=0)
    await inr.wait_abort(80, 0)
    await inr.cycles(TRANSIT)
    opening = await inr.contribute(port=b, gid=80, seq=1, data=values(b, 1))
    assert opening.outcome.action == "accepted", opening.outcome
    await inr.cycles(TRANSIT)

    # Truncation ends the stalled packet and must leave seq 1 alone
    inr.resume(slice_of(a))
    await inr.wait_transfer(transfer)

    # The ingress counts the packet that the model was shown whole
    inr.model.counters[Counter.TRUNCATED] += 1
    await inr.cycles(TRANSIT)
    assert not inr.arrivals.get((Opcode.ABORT, 80, 1)), "seq 1 aborted by the truncation of seq 0"
    await inr.contribute(port=a, gid=80, seq=1, data=values(a, 1))
    await inr.wait_multicast(80, 1)
    await inr.finish()


# ==============================================================================
# Retention deadline meets a reused slot
# ==============================================================================


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_retention_meets_reuse(dut):
    """Seq 0 is released early and its slot retains seq 5 when seq 0's retention deadline comes."""
    inr = Inr(dut)
    await inr.start(timeout=REUSE_TIMEOUT, retention=REUSE_RETENTION)
    a, b = port_on(1, 3), port_on(3, 8)
    await reserve_all_but(inr, 999, 5)
    await inr.group_create(gid=90, children=mask_of([a, b]), root=True, dtype="int32", quota=5)

    async def complete(seq):
        for port in (a, b):
            await inr.contribute(port=port, gid=90, seq=seq, data=values(port, seq))
        await inr.wait_multicast(90, seq)
        return inr.cycle

    # Seq 0 to 3 retained, then seq 4 releases seq 0 and seq 5 takes its slot
    retained = await complete(0)
    for seq in range(1, 4):
        await complete(seq)
    await inr.cycles(REUSE_DELAY - (inr.cycle - retained))
    await complete(4)
    await inr.cycles(TRANSIT)
    reused = await complete(5)

    # Past seq 0's deadline, before seq 5's own
    probe = retained + REUSE_RETENTION + SLOT_VISIT_PERIOD + TRANSIT
    assert probe < reused + REUSE_RETENTION - SLOT_VISIT_PERIOD - TRANSIT
    await inr.cycles(probe - inr.cycle)
    transfer = await inr.contribute(port=a, gid=90, seq=5, data=values(a, 5))
    assert transfer.outcome.action == "replay", transfer.outcome
    await inr.wait_replay(90, 5, a)
    await inr.finish()


# ==============================================================================
# Group command meets traffic
# ==============================================================================


PACKET_FIRST  = ("packet", "command")
COMMAND_FIRST = ("command", "packet")


class Handshakes:
    """Cycles of the AXI4-Lite write address and write data handshakes."""

    def __init__(self, inr: Inr):
        self.dut = inr.dut
        self.addresses = []
        self.data = []
        inr.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        if int(self.dut.i_axil_awvalid.value) and int(self.dut.o_axil_awready.value):
            self.addresses.append(cycle)
        if int(self.dut.i_axil_wvalid.value) and int(self.dut.o_axil_wready.value):
            self.data.append(cycle)

    @property
    def written(self) -> int:
        return max(self.addresses[-1], self.data[-1])


def unjudged(inr: Inr, ingress: int, frame, hold: bool = False) -> Transfer:
    """A packet sent without a model decision, which is taken once its order is known."""
    transfer = Transfer(frame, on_end=lambda done, cycle: done.finished.set(), hold_first=hold)
    transfer.finished = Event()
    transfer.outcome = None
    inr.sources[ingress].send(transfer)
    return transfer


async def scheduled(inr: Inr, actions: list):
    """Run each (cycle, action) from the cycle hook, then wait for the writes they start."""
    tasks = []
    last = max(cycle for cycle, _ in actions)

    def run(cycle):
        for when, action in actions:
            task = action() if when == cycle else None
            if task is not None:
                tasks.append(task)
    inr.cycle_hooks.append(run)
    while inr.cycle <= last:
        await inr.edge
    inr.cycle_hooks.remove(run)
    for task in tasks:
        await task


async def write_latency(inr: Inr, address: int, value: int) -> int:
    """Write a register from the cycle hook and return the cycles until it is written."""
    handshakes = Handshakes(inr)
    issue = inr.cycle + 2
    await scheduled(inr, [(issue, lambda: cocotb.start_soon(inr.write(address, value)))])
    inr.cycle_hooks.remove(handshakes.sample)
    return handshakes.written - issue


def serial_outcome(inr: Inr, order: tuple, early: Transfer, late: Transfer, command: Command,
                   gid: int, config: GroupConfig | None, written: int) -> tuple:
    """Command status, packets, fault records and model of one serial order, played on a copy."""
    probe = model_copy(inr)
    emitted = []
    probe.listeners.append(emitted.append)
    faults = len(probe.faults)
    status = None
    for step in order:
        if step == "packet":
            probe.receive(early.frame, now=early.start_cycle)
        else:
            probe.advance(written)
            status = probe.create(gid, config) if command == Command.CREATE else probe.destroy(gid)
    probe.receive(late.frame, now=late.start_cycle)
    packets = [expected for expected in emitted if not expected.optional]
    return status, packets, probe.faults[faults:], probe


def records_match(wanted: list, seen: list) -> bool:
    missing, extra = pair_off(wanted, seen, lambda record, found: record.matches(*found))
    return not missing and not extra


def outcome_problems(inr: Inr, played: tuple, status: int, packets: list, records: list,
                     counters: list) -> list:
    """Where the design's outcome differs from one serial order, empty if it matches."""
    wanted_status, wanted_packets, wanted_records, probe = played
    problems = []
    if status != wanted_status:
        problems.append(f"status {status}, expected {CommandStatus(wanted_status).name}")

    # Packets with their bitmaps and data
    missing, extra = pair_off(wanted_packets, packets,
                              lambda wanted, packet: wanted.fits(packet) and not wanted.check(packet))
    problems += [f"no packet fits {wanted.describe()}" for wanted in missing]
    problems += [f"packet {packet.describe()} not expected" for packet in extra]

    if not records_match(wanted_records, records):
        wanted = ", ".join(record.describe() for record in wanted_records) or "none"
        problems.append(f"fault records {records}, expected {wanted}")

    for index in range(len(counters)):
        if index in inr.loose_counters:
            continue
        expected = int(probe.counters[index])
        low = expected - int(probe.counter_margin[index])
        high = expected + int(probe.counter_margin[index]) + int(probe.counter_extra[index])
        if not low <= counters[index] <= high:
            problems.append(f"counter {Counter(index).name} {counters[index]}, expected {expected}")
    return problems


async def command_meets_packet(inr: Inr, gid: int, command: Command, config: GroupConfig | None,
                               before: tuple, after: tuple, gap: int, rewrite: int | None = None) -> tuple:
    """Write GRP_CMD gap cycles after one packet's first beat, send another once
    GRP_STATUS shows the command done, and hand the model the one serial order
    that the outcome fits. rewrite is a children mask written to the staging
    registers right behind GRP_CMD. Returns the order and the achieved gap."""
    if config is not None:
        await inr.write(Reg.GRP_CHILDREN_LO, config.children & 0xFFFFFFFF)
        await inr.write(Reg.GRP_CHILDREN_HI, config.children >> 32)
        await inr.write(Reg.GRP_CONFIG, group_config_word(config.parent_port, config.rank, config.root,
                                                          config.dtype, config.operator))
        await inr.write(Reg.GRP_QUOTA, config.quota)
        await inr.write(Reg.GRP_BASE, 0)
    latency = await write_latency(inr, Reg.GRP_ID, gid)

    # Packet released and GRP_CMD issued so that they meet gap cycles apart
    assert not any(source.busy for source in inr.sources), "an ingress still holds a packet"
    early = unjudged(inr, *before, hold=True)
    target = inr.cycle + max(latency, gap + 1) + 2

    def release():
        early.hold_first = False

    handshakes = Handshakes(inr)
    await scheduled(inr, [(target - gap - 1, release),
                          (target - latency, lambda: cocotb.start_soon(inr.write(Reg.GRP_CMD, command)))])
    inr.cycle_hooks.remove(handshakes.sample)
    written = handshakes.written
    if rewrite is not None:
        await inr.write(Reg.GRP_CHILDREN_LO, rewrite & 0xFFFFFFFF)
        await inr.write(Reg.GRP_CHILDREN_HI, rewrite >> 32)
    issued = inr.cycle
    while True:
        word = await inr.read(Reg.GRP_STATUS)
        if not word & 1:
            break
        assert inr.cycle - issued < COMMAND_TIMEOUT, f"{command.name} of group {gid} stayed busy"
    done = inr.cycle

    # Packet behind the command
    late = unjudged(inr, *after)
    await inr.wait_transfer(early)
    await inr.wait_transfer(late)
    achieved = written - early.start_cycle
    assert achieved == gap, f"GRP_CMD written {achieved} cycles after the packet, planned {gap}"
    assert late.start_cycle > done, f"packet taken at cycle {late.start_cycle}, status read at {done}"

    # Outcome seen at the ports
    await inr.cycles(TRANSIT)
    _, status, _ = group_status_fields(word)
    packets = [packet for packet in inr.scoreboard.unmatched if packet.header.group == gid]
    records = await inr.faults(timeout=TRANSIT)
    counters = await inr.read_counters()

    # Serial orders it may fit
    allowed = [PACKET_FIRST] if gap >= ORDERED_GAP else [PACKET_FIRST, COMMAND_FIRST]
    name = f"{command.name} {gap} cycles after a packet"
    fitting = []
    for order in (PACKET_FIRST, COMMAND_FIRST):
        played = serial_outcome(inr, order, early, late, command, gid, config, written)
        problems = outcome_problems(inr, played, status, packets, records, counters)
        if problems:
            inr.log.info("%s, against %s then %s: %s", name, *order, "; ".join(problems))
        else:
            fitting.append(order)
    assert len(fitting) == 1, f"{name}: outcome fits {len(fitting)} serial orders"
    order = fitting[0]
    assert order in allowed, f"{name}: {order[0]} handled before {order[1]}"

    # Model decisions in that order
    for step in order:
        if step == "packet":
            inr._on_start(early, early.start_cycle)
        else:
            inr.model.advance(written)
            if command == Command.CREATE:
                inr.model.create(gid, config)
            else:
                inr.model.destroy(gid)
    inr._on_start(late, late.start_cycle)
    inr._on_end(early, early.end_cycle)
    inr._on_end(late, late.end_cycle)
    return order, achieved


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_command_meets_traffic(dut):
    """A packet three or more cycles ahead of GRP_CMD is handled first, one or two ahead in either order."""
    inr = await started(dut)
    a, b = port_on(0, 4), port_on(1, 9)
    config = GroupConfig(children=mask_of([a, b]), parent_port=0, rank=0, root=True,
                         dtype=DTYPE_NAMES["int32"], operator=OPERATOR_NAMES["sum"], quota=2)
    taken = {}

    for index, gap in enumerate(COMMAND_GAPS):
        gid = 40 + index

        # Create, the first one with the children mask rewritten while it runs
        order, achieved = await command_meets_packet(
            inr, gid, Command.CREATE, config,
            (slice_of(a), inr.contribution_frame(a, gid, 0, values(a, 0), dtype="int32")),
            (slice_of(b), inr.contribution_frame(b, gid, 0, values(b, 0), dtype="int32")),
            gap, rewrite=mask_of([b]) if index == 0 else None)
        taken[("create", achieved)] = order
        await inr.contribute(port=a, gid=gid, seq=0, data=values(a, 0))
        await inr.wait_multicast(gid, 0)
        await inr.cycles(TRANSIT)
        await inr.check_faults()

        # Destroy, after which the open operation still finishes
        order, achieved = await command_meets_packet(
            inr, gid, Command.DESTROY, None,
            (slice_of(a), inr.contribution_frame(a, gid, 1, values(a, 1))),
            (slice_of(a), inr.contribution_frame(a, gid, 2, values(a, 2))),
            gap)
        taken[("destroy", achieved)] = order
        closing = await inr.contribute(port=b, gid=gid, seq=1, data=values(b, 1))
        if order == PACKET_FIRST:
            await inr.wait_multicast(gid, 1)
        else:
            assert closing.outcome.action == "nack_stale", closing.outcome
            await inr.wait_nack(gid, 1, b, NackReason.STALE)
        await inr.cycles(TRANSIT)
        await inr.check_faults()

    for (command, gap), order in sorted(taken.items()):
        inr.log.info("%s %d cycles after the packet: %s first", command, gap, order[0])
    for command in ("create", "destroy"):
        assert all((command, gap) in taken for gap in range(1, ORDERED_GAP)), f"{command}: gaps {sorted(taken)}"
    await inr.finish()


# ==============================================================================
# Counter read meets an increment
# ==============================================================================


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_counter_read_meets_increment(dut):
    """DUPLICATES read back to back while duplicates from four ingresses count about one a cycle."""
    inr = await started(dut)
    ports = [port_on(index, 3 * index + 1) for index in range(4)]
    silent = port_on(0, 15)
    await inr.group_create(gid=60, children=mask_of(ports + [silent]), root=True, dtype="int32", quota=1)
    for port in ports:
        await inr.contribute(port=port, gid=60, seq=0, data=values(port, 0))
    await inr.cycles(TRANSIT)

    # Model count after each cycle
    history = {}

    def sample(cycle):
        history[cycle] = int(inr.model.counters[Counter.DUPLICATES])
    inr.cycle_hooks.append(sample)

    # Reads while the bursts run
    reads = []
    address = counter_address(Counter.DUPLICATES)
    for port in ports:
        for _ in range(DUPLICATE_BURST):
            inr.queue(slice_of(port), inr.contribution_frame(port, 60, 0, values(port, 0)))
    while any(source.busy for source in inr.sources):
        value = await inr.read(address)
        reads.append((inr.cycle, value))
    await inr.cycles(TRANSIT)
    reads.append((inr.cycle, await inr.read(address)))
    inr.cycle_hooks.remove(sample)

    # Never ahead of the packets taken, never backwards
    previous = 0
    for cycle, value in reads:
        assert value <= history[cycle], f"DUPLICATES read {value} at cycle {cycle}, only {history[cycle]} taken"
        assert value >= previous, f"DUPLICATES read {value} at cycle {cycle} after {previous}"
        previous = value
    total = len(ports) * DUPLICATE_BURST
    middle = sum(0 < value < total for _, value in reads)
    assert middle >= 10, f"only {middle} reads fell inside the bursts"
    assert reads[-1][1] == history[reads[-1][0]] == total, f"DUPLICATES {reads[-1][1]}, expected {total}"
    counting = [cycle for cycle, count in history.items() if 0 < count < total]
    inr.log.info("%d reads, %d of them inside the bursts, %d duplicates taken in %d cycles", len(reads), middle,
                 total, max(counting) - min(counting) + 2)
    await inr.finish()


# ==============================================================================
# Fault record meets a pop
# ==============================================================================


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_fault_record_meets_pop(dut):
    """Bursts of COUNT_MISMATCH records arrive while the queue head is read and popped."""
    inr = await started(dut)
    ports = [port_on(index, 5 * index + 2) for index in range(4)]
    await inr.group_create(gid=70, children=mask_of(ports), root=True, dtype="int32", quota=1)
    await inr.contribute(port=ports[0], gid=70, seq=0, data=values(ports[0], 0))
    await inr.cycles(TRANSIT)

    # Popper, with the level after each pop
    popped = []
    levels = []
    stop = Event()

    async def pop_forever():
        while not stop.is_set():
            head = await inr.read(Reg.FAULT_HEAD0)
            if not head >> 31:
                await inr.cycles(4)
                continue
            second = await inr.read(Reg.FAULT_HEAD1)
            third = await inr.read(Reg.FAULT_HEAD2)
            await inr.write(Reg.FAULT_POP, 1)
            popped.append((head >> 24 & 0x1F, head & 0x3FF, second & 0xFFFF, second >> 16 & 0x1FF, third & 0x3F))
            levels.append((inr.cycle, await inr.read(Reg.FAULT_LEVEL)))
    popper = cocotb.start_soon(pop_forever())

    # Bursts of mismatched counts, each drained before the next
    wanted = 0
    for _ in range(MISMATCH_ROUNDS):
        for port in ports:
            for _ in range(MISMATCH_BURST):
                inr.queue(slice_of(port), inr.contribution_frame(port, 70, 0, values(port, 0, 2 * COUNT)))
        wanted += len(ports) * MISMATCH_BURST
        while len(popped) < wanted and inr.cycle < 200_000:
            await inr.cycles(16)
        levels.append(None)
    await inr.cycles(TRANSIT)
    stop.set()
    await popper

    # Pops between which records kept arriving
    during = 0
    densest = 0.0
    for before, after in zip(levels, levels[1:]):
        if before is None or after is None:
            continue
        pushes = after[1] - before[1] + 1
        if pushes > 0:
            during += 1
            densest = max(densest, pushes / (after[0] - before[0]))
    assert during >= MISMATCH_ROUNDS, f"only {during} pops while records were being written"

    # Every record once, nothing lost or left
    inr.fault_log += popped
    problems = inr.fault_problems()
    assert not problems, "; ".join(problems[:4])
    assert len(popped) == wanted, f"{len(popped)} records popped, expected {wanted}"
    assert await inr.read(Reg.FAULT_LEVEL) == 0
    assert await inr.read(Reg.FAULT_OVERFLOW) == 0
    inr.fault_log = []
    inr.model.faults = []
    inr.log.info("%d records, %d pops while records were written, at most %.2f records a cycle between two",
                 len(popped), during, densest)
    await inr.finish()


# ==============================================================================
# Header errors meet the fault queue
# ==============================================================================


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_header_errors_meet(dut):
    """CRC errors on all four ingresses at once, each packet one beat, into one fault queue."""
    inr = await started(dut)

    # Each record names its packet by group and rank
    sent = set()
    for index in range(4):
        for number in range(HEADER_ERROR_BURST):
            group, rank = 600 + number, port_on(index, number)
            bad = Header(opcode=Opcode.CONTRIBUTION, group=group, seq=number, rank=rank, count=1)
            inr.queue(index, build_frame(bad.with_fields(crc=0), bytes(4)))
            sent.add((group, rank))
    while any(source.busy for source in inr.sources):
        await inr.cycles(4)
    await inr.cycles(TRANSIT)

    # Every packet counted, each record once, and every other record lost
    records = await inr.faults(timeout=0)
    kept = [(group, rank) for kind, group, _, _, rank in records if kind == FaultKind.HDR_CRC]
    assert len(kept) == len(records), f"records other than HDR_CRC: {records}"
    assert len(set(kept)) == len(kept), "a record came out twice"
    assert set(kept) <= sent, f"records of packets never sent: {set(kept) - sent}"
    assert await inr.read(counter_address(Counter.HDR_CRC)) == len(sent)
    inr.expected_overflow = len(sent) - len(kept)
    assert await inr.read(Reg.FAULT_OVERFLOW) == inr.expected_overflow
    inr.log.info("%d of %d records kept, the rest lost in full header-error queues", len(kept), len(sent))

    # Lost records are allowed, so the model's list is replaced by those seen
    inr.fault_log = []
    inr.model.faults = []
    await inr.finish()


# ==============================================================================
# Slot return meets an opening contribution
# ==============================================================================

# Cycles between the first beats of the ABORT that frees the last slot and of
# the contribution that opens the next operation, and the first of them at
# which the contribution gets the slot
RETURN_GAPS   = list(range(8, 21))
RETURN_OFFSET = 14

# Groups that hold every slot, each with four operations missing one child
FULL_GROUPS     = 128
FULL_OPERATIONS = 4

# A late group opens four operations, the most it can complete without
# releasing a retained slot
LATE_OPERATIONS = 4


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_slot_return_offset(dut):
    """A child's ABORT frees the last slot k cycles before another group opens an operation."""
    inr = await started(dut)

    # Every slot held by an open operation
    full = []
    for index in range(FULL_GROUPS):
        gid = 400 + index
        a, b = port_on(index % 4, index), port_on((index + 1) % 4, index + 7)
        assert await inr.group_create(gid=gid, children=mask_of([a, b]), root=True, dtype="int32",
                                      quota=0) == CommandStatus.OK
        for seq in range(FULL_OPERATIONS):
            inr.queue(slice_of(a), inr.contribution_frame(a, gid, seq, values(a, seq, 1)))
            full.append((gid, seq, b))
    await inr.wait_idle()
    await inr.cycles(TRANSIT)
    assert inr.model.slots_in_use() == SLOTS and inr.model.unreserved() == 0

    trials = RETURN_GAPS + RETURN_GAPS[::-1]
    seen = []
    address = counter_address(Counter.NACK_NO_SLOT)
    for index, gap in enumerate(trials):
        if index % LATE_OPERATIONS == 0:
            number = index // LATE_OPERATIONS
            gid = 600 + number
            opener, closer = port_on(number % 4, 2 * number), port_on((number + 2) % 4, 2 * number + 1)
            assert await inr.group_create(gid=gid, children=mask_of([opener, closer]), root=True,
                                          dtype="int32", quota=0) == CommandStatus.OK
        seq = index % LATE_OPERATIONS

        # ABORT of a full operation on another ingress than the opener's
        victim = next(item for item in full if slice_of(item[2]) != slice_of(opener))
        full.remove(victim)
        full_gid, full_seq, child = victim
        nacks = await inr.read(address)
        plan = [(0, slice_of(child), inr.control_frame(Opcode.ABORT, full_gid, full_seq, child, Direction.UP)),
                (gap, slice_of(opener), inr.contribution_frame(opener, gid, seq, values(opener, seq, 1)))]
        order, fitting = await meet(inr, plan, [(0, 1), (1, 0)], name=f"slot return {gap} cycles ahead")
        assert len(fitting) == 1, f"gap {gap}: outcome fits both orders"
        granted = order == (0, 1)
        step = await inr.read(address) - nacks
        nacked = bool(inr.arrivals.get((Opcode.NACK, gid, seq)))
        seen.append((gap, granted, step, nacked))
        inr.log.info("gap %d: %s, NACK_NO_SLOT +%d", gap, "slot" if granted else "no-slot NACK", step)

        # A NACKed opener retries into the freed slot, then the operation completes
        if not granted:
            await inr.wait_nack(gid, seq, opener, NackReason.NO_SLOT)
            transfer = await inr.contribute(port=opener, gid=gid, seq=seq, data=values(opener, seq, 1))
            assert transfer.outcome.action == "accepted", f"gap {gap}: retry {transfer.outcome.action}"
        await inr.contribute(port=closer, gid=gid, seq=seq, data=values(closer, seq, 1))
        await inr.wait_multicast(gid, seq)
        await inr.check_faults()
        assert inr.model.slots_in_use() == SLOTS

    # Exactly the boundary, with the counter and the NACK in step
    wrong = [(gap, granted, step, nacked) for gap, granted, step, nacked in seen
             if granted != (gap >= RETURN_OFFSET) or step != int(not granted) or nacked == granted]
    assert not wrong, "gap, slot granted, NACK_NO_SLOT step, NACK seen: " + "; ".join(map(str, wrong))
    await inr.finish()


# ==============================================================================
# Packets of one operation on the egress ports
# ==============================================================================

# Elements of the held multicast, nine beats with its header
ORDER_COUNT = 256

# Cycles the multicast is held after the first duplicates, beyond the
# model's wait for a header, so that those duplicates are decided before
# the multicast ends
ORDER_HOLD = 400

# Duplicates per child around the release of the held port, and their spacing
ORDER_DUPLICATES = 12
ORDER_SPACING    = 5

# Non-root groups aborted by a child, one after another on one ingress
ABORT_GROUPS = 6


def port_holding(inr: Inr, gid: int):
    """Egress whose stalled beat is the first beat of a packet of the group, or None."""
    for sink in inr.sinks:
        if sink.held is None or sink.beats:
            continue
        header = Header.decode(sink.data.value.to_unsigned().to_bytes(128, "little")[:32])
        if header.group == gid:
            return sink.index
    return None


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_egress_order_one_operation(dut):
    """A replay after its held multicast, and ABORT down ahead of ABORT up on one port."""
    inr = await started(dut)
    a, b = port_on(0, 3), port_on(1, 5)
    await inr.group_create(gid=700, children=mask_of([a, b]), root=True, dtype="int32", quota=1)

    # Multicast stalled on its first beat
    inr.hold_egress()
    for port in (a, b):
        await inr.contribute(port=port, gid=700, seq=0, data=values(port, 0, ORDER_COUNT))
    held = await held_port(inr, 700)

    # Duplicates while it is held are dropped
    for port in (a, b):
        transfer = await inr.contribute(port=port, gid=700, seq=0, data=values(port, 0, ORDER_COUNT))
        assert transfer.outcome.action == "duplicate", transfer.outcome
    await inr.cycles(ORDER_HOLD)
    assert not inr.arrivals.get((Opcode.RESULT, 700, 0)), "result left a held port"

    # Port opened at random while duplicates keep arriving
    duplicates = [(ORDER_SPACING * index, slice_of(port),
                   inr.contribution_frame(port, 700, 0, values(port, 0, ORDER_COUNT)))
                  for index in range(ORDER_DUPLICATES) for port in (a, b)]
    release = ORDER_SPACING * ORDER_DUPLICATES // 3

    def open_port(cycle):
        if cycle >= opened_at:
            inr.sinks[held].backpressure.on_probability = 0.5
            inr.cycle_hooks.remove(open_port)
    opened_at = inr.cycle + release
    inr.cycle_hooks.append(open_port)
    pending = [(offset, inr.queue(ingress, frame, hold=True)) for offset, ingress, frame in duplicates]

    def release_duplicates(cycle):
        for offset, transfer in pending:
            if cycle >= opened_at - release + offset:
                transfer.hold_first = False
    inr.cycle_hooks.append(release_duplicates)
    multicast = await inr.wait_multicast(700, 0)
    await inr.cycles(TRANSIT)
    inr.cycle_hooks.remove(release_duplicates)
    for _, transfer in pending:
        transfer.hold_first = False
    inr.hold_egress(False)

    # A duplicate well after the multicast is surely replayed
    transfer = await inr.contribute(port=a, gid=700, seq=0, data=values(a, 0, ORDER_COUNT))
    assert transfer.outcome.action == "replay", transfer.outcome
    await inr.wait_replay(700, 0, a)
    await inr.cycles(TRANSIT)

    # Every replay after the multicast, and the held port's packets whole
    assert multicast.port == held and not multicast.errors
    assert len(multicast.beats) == 1 + ORDER_COUNT * 4 // 128
    replays = [packet for packet in inr.arrivals[(Opcode.RESULT, 700, 0)] if not packet.multicast]
    early = [packet.describe() for packet in replays if packet.start_cycle <= multicast.end_cycle]
    assert not early, f"replays before the multicast's last beat at cycle {multicast.end_cycle}: {early}"
    on_port = [packet for packet in inr.scoreboard.history if packet.port == held]
    broken = [packet.describe() for packet in on_port if packet.errors]
    assert not broken, f"packets on egress {held} not whole: {broken}"
    assert not inr.scoreboard.errors, inr.scoreboard.errors[0]
    inr.log.info("multicast on egress %d, cycles %d to %d, %d replays from cycle %d", held,
                 multicast.start_cycle, multicast.end_cycle, len(replays),
                 min(packet.start_cycle for packet in replays))

    # Children's ABORTs in a row on one ingress, with the egress held
    aborts = []
    for index in range(ABORT_GROUPS):
        gid = 710 + index
        opener, child = port_on(index % 4, 6 + index), port_on(2, 7 + index)
        parent = port_on(index // 2 % 4, 15)
        await inr.group_create(gid=gid, children=mask_of([opener, child]), parent_port=parent, root=False,
                               dtype="int32", quota=1, rank=index)
        await inr.contribute(port=opener, gid=gid, seq=0, data=values(opener, 0))
        aborts.append((gid, child))
    await inr.cycles(TRANSIT)
    inr.hold_egress()
    for gid, child in aborts:
        inr.queue(slice_of(child), inr.control_frame(Opcode.ABORT, gid, 0, child, Direction.UP))
    while any(source.busy for source in inr.sources):
        await inr.cycles(4)
    await inr.cycles(TRANSIT)
    inr.hold_egress(False)
    await inr.cycles(TRANSIT)

    # On each port, in decision order and down before up
    decided = [(gid, direction) for gid, _ in aborts for direction in (Direction.DOWN, Direction.UP)]
    shared = 0
    for sink in inr.sinks:
        sent = [(packet.header.group, packet.header.direction) for packet in inr.scoreboard.history
                if packet.port == sink.index and packet.header.opcode == Opcode.ABORT
                and packet.header.group in range(710, 710 + ABORT_GROUPS)]
        assert sent == [item for item in decided if item in sent], f"egress {sink.index} sent ABORTs as {sent}"
        shared += sum((gid, Direction.DOWN) in sent and (gid, Direction.UP) in sent for gid, _ in aborts)
        inr.log.info("egress %d: ABORTs %s", sink.index,
                     ", ".join(f"{gid} {Direction(direction).name}" for gid, direction in sent) or "none")
    assert shared, "no ABORT down and ABORT up of one operation left on one port"
    await inr.finish()


# ==============================================================================
# Resend and ABORT behind the packet they follow
# ==============================================================================

# Timers of the resend test. The partial is held past the first retry deadline.
RESEND_TIMEOUT   = 1024
RESEND_RETENTION = 4096

# Cycles for a beat to be merged into the slot, and the two bits of one lane
# pair that its code cannot correct
MERGE_CYCLES = 120
DOUBLE_DATA  = (data_bit(4, 3), data_bit(5, 30))

# Word of the poisoned multicast that carries the error
POISONED_BEAT = 2

# Root groups of one child whose packets show that the held port does not
# keep a later packet back
PROBE_GROUPS = (741, 742)
PROBE_SEQ    = 20


async def held_port(inr: Inr, gid: int) -> int:
    """Wait for the group's packet to stall on its first beat, then open every other egress."""
    start = inr.cycle
    held = None
    while held is None:
        assert inr.cycle - start < TRANSIT * 4, f"no packet of group {gid} reached an egress"
        await inr.cycles(1)
        held = port_holding(inr, gid)
    for sink in inr.sinks:
        if sink.index != held:
            sink.backpressure.on_probability = 1.0
    return held


def operation_opened(inr: Inr, gid: int, seq: int) -> int:
    return next(operation.opened for operation in reversed(inr.model.operations)
                if (operation.gid, operation.seq) == (gid, seq))


def slot_words(inr: Inr) -> list:
    return [read_top(inr.dut, slot, 0) for slot in range(SLOTS)]


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_resend_after_partial(dut):
    """Retry resends of a partial held past its first retry deadline leave after its last beat."""
    inr = Inr(dut)
    await inr.start(timeout=RESEND_TIMEOUT, retention=RESEND_RETENTION)
    a, b = port_on(0, 9), port_on(2, 4)
    parent = port_on(1, 14)
    await inr.group_create(gid=740, children=mask_of([a, b]), parent_port=parent, root=False,
                           dtype="int32", quota=1, rank=12)

    # Partial stalled on its first beat, every other port open
    inr.hold_egress()
    for port in (a, b):
        await inr.contribute(port=port, gid=740, seq=0, data=values(port, 0, ORDER_COUNT))
    opened = operation_opened(inr, 740, 0)
    wanted = inr.model.groups[740].entry(0).partial_packet
    held = await held_port(inr, 740)

    # Sends of other groups made during the hold, so that one requested then
    # finds the held port's contexts busy and can leave on another port
    for index, gid in enumerate(PROBE_GROUPS):
        child = port_on(3, 2 + index)
        await inr.group_create(gid=gid, children=mask_of([child]), root=True, dtype="int32", quota=1)
        await inr.contribute(port=child, gid=gid, seq=0, data=values(child, 0))

    # Held until the first retry deadline has surely fired
    await inr.cycles(opened + RESEND_TIMEOUT + TIMER_LATE + TRANSIT - inr.cycle)
    early = [packet.describe() for packet in inr.arrivals.get((Opcode.CONTRIBUTION, 740, 0), [])]
    assert not early, f"upward packets while the partial was held: {early}"
    inr.sinks[held].backpressure.on_probability = 1.0

    # The parent never answers, so the operation runs to its abort deadline
    await inr.cycles(opened + 4 * RESEND_TIMEOUT + TIMER_LATE + TRANSIT - inr.cycle)
    await inr.wait_abort(740, 0, Direction.UP, port=parent)

    # Partial first on the held port, and every resend after its last beat
    upward = inr.arrivals.get((Opcode.CONTRIBUTION, 740, 0), [])
    partial = min((packet for packet in upward if packet.port == held), key=lambda packet: packet.start_cycle)
    resends = [packet for packet in upward if packet is not partial]
    inr.log.info("partial on egress %d, cycles %d to %d; resends %s", held, partial.start_cycle,
                 partial.end_cycle, ", ".join(f"egress {packet.port} cycle {packet.start_cycle}"
                                              for packet in resends) or "none")
    probes = [await inr.wait_multicast(gid, 0) for gid in PROBE_GROUPS]
    inr.log.info("sends made during the hold: %s",
                 ", ".join(f"egress {packet.port} cycle {packet.start_cycle}" for packet in probes))
    assert any(packet.end_cycle < partial.start_cycle for packet in probes), \
        "no send made during the hold left before the partial, so a resend could not have either"
    assert resends, "no resend after the partial was released"
    early = [packet.describe() for packet in resends if packet.start_cycle <= partial.end_cycle]
    assert not early, f"resends before the partial's last beat at cycle {partial.end_cycle}: {early}"

    # Partial and resends whole, with the model's partial data
    assert not partial.errors and not partial.discard, partial.describe()
    problems = wanted.payload.check(partial.payload)
    assert not problems, f"partial against the model: {problems}"
    for resend in resends:
        assert not resend.errors and not resend.discard, resend.describe()
        assert resend.destination == parent and not resend.multicast, resend.describe()
        assert resend.payload == partial.payload, f"{resend.describe()} does not carry the partial"
    await inr.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_abort_after_poisoned_send(dut):
    """The ABORT down that a poisoned root multicast causes leaves after the multicast's last beat."""
    inr = await started(dut)
    a, b, c = port_on(0, 2), port_on(1, 6), port_on(3, 11)
    await inr.group_create(gid=750, children=mask_of([a, b, c]), root=True, dtype="int32", quota=1)
    data = {port: values(port, 0, ORDER_COUNT) for port in (a, b, c)}

    # Slot found by the word its opening contribution writes
    before = slot_words(inr)
    await inr.contribute(port=a, gid=750, seq=0, data=data[a])
    await inr.cycles(MERGE_CYCLES)
    after = slot_words(inr)
    changed = [slot for slot in range(SLOTS) if before[slot] != after[slot]]
    assert len(changed) == 1, f"opening contribution changed slots {changed}"
    await inr.contribute(port=b, gid=750, seq=0, data=data[b])
    await inr.cycles(MERGE_CYCLES)

    # The completing merge meets an uncorrectable word in RETAIN, so the
    # slot is poisoned and its multicast ends discarded
    flip_top(dut, changed[0], POISONED_BEAT, *DOUBLE_DATA)
    inr.model.poison_input(750, 0)
    inr.hold_egress()
    transfer = await inr.contribute(port=c, gid=750, seq=0, data=data[c])
    assert transfer.outcome.action == "complete", transfer.outcome
    inr.model.memory_error(750, 0)
    held = await held_port(inr, 750)

    # A NACK decided during the hold, which may leave on any open port
    probe = port_on(2, 12)
    await inr.group_create(gid=PROBE_GROUPS[0], children=mask_of([probe]), root=True, dtype="int32", quota=1)
    transfer = await inr.contribute(port=probe, gid=PROBE_GROUPS[0], seq=PROBE_SEQ, data=values(probe, 0))
    assert transfer.outcome.action == "nack_window", transfer.outcome

    # No ABORT while the multicast is held
    await inr.cycles(ORDER_HOLD)
    early = [packet.describe() for packet in inr.arrivals.get((Opcode.ABORT, 750, 0), [])]
    assert not early, f"ABORT while the multicast was held: {early}"
    inr.sinks[held].backpressure.on_probability = 1.0
    multicast = await inr.wait_multicast(750, 0)
    await inr.wait_abort(750, 0, Direction.DOWN)
    await inr.cycles(TRANSIT)

    # Every ABORT after the multicast's last beat
    assert multicast.port == held and multicast.discard and not multicast.errors, multicast.describe()
    aborts = [packet for packet in inr.scoreboard.history if packet_filter(Opcode.ABORT, 750, 0)(packet)]
    inr.log.info("multicast on egress %d, cycles %d to %d; ABORTs %s", held, multicast.start_cycle,
                 multicast.end_cycle, ", ".join(f"egress {packet.port} cycle {packet.start_cycle}"
                                                for packet in aborts))
    assert len(aborts) == 1 and aborts[0].header.direction == Direction.DOWN, \
        [packet.describe() for packet in aborts]
    nack = inr.arrivals[(Opcode.NACK, PROBE_GROUPS[0], PROBE_SEQ)][0]
    inr.log.info("NACK decided during the hold on egress %d at cycle %d", nack.port, nack.start_cycle)
    assert nack.end_cycle < multicast.start_cycle, \
        "the NACK decided during the hold waited for the held port, so an early ABORT would have too"
    early = [packet.describe() for packet in aborts if packet.start_cycle <= multicast.end_cycle]
    assert not early, f"ABORT before the multicast's last beat at cycle {multicast.end_cycle}: {early}"
    await inr.check_faults()
    await inr.finish()
