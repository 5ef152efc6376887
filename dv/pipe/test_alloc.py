# ==============================================================================
# test_alloc.py : slot allocation, free list wrap, poison and create base
# ==============================================================================

import copy
import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb

import pipe_fields as f
import pipe_model as m
from pipe_env import BANKS, CHECK_DELAY, PORTS, PipeBench

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Command layout with the window base, the top field of the command
CMD_WITH_BASE = f.Layout(("base", 16), *f.CMD.fields)

FIRST_SPARE_GROUP = 100
LAST_SPARE_GROUP = 999


def mask(*ranks):
    value = 0
    for rank in ranks:
        value |= 1 << rank
    return value


# ==============================================================================
# Model and bench with a slot that may be returned in time or not
# ==============================================================================

@dataclass
class Fork:
    cycle: int
    out: m.Outputs
    alt: m.PipeModel
    alt_out: m.Outputs
    checks: int
    alt_checks: int


class AllocModel(m.PipeModel):
    """Table model that also knows the window base of a create.

    While race_slot has been let go but not yet seen back in the free list,
    a contribution that finds no other slot may get it or a no-slot NACK.
    The model then keeps both outcomes and the bench keeps the one that the
    decision shows.
    """

    def __init__(self, ctrl_room, retries, bench):
        super().__init__(ctrl_room, retries)
        self.bench = bench
        self.race_slot = None

    def header(self, hdr):
        slot = self.race_slot
        operation = self.ops.get(slot) if slot is not None else None
        if operation is not None and operation.detached and not operation.sends \
                and not self.free_list:
            owed = len(self.checks)
            alt = copy.deepcopy(self, {id(self.bench): self.bench})
            alt.race_slot = None
            alt.free_returned(slot)
            alt_out = m.PipeModel.header(alt, hdr)
            out = m.PipeModel.header(self, hdr)
            if alt_out.alloc is not None and out.alloc is None:
                self.bench.forks.append(Fork(self.bench.cycle, out, alt, alt_out,
                                             len(self.checks) - owed, len(alt.checks) - owed))
            return out
        return super().header(hdr)

    def command(self, cmd):
        out = super().command(cmd)
        if cmd["kind"] == m.CREATE and out.rsp["status"] == m.OK:
            self.group(cmd["group"]).base = cmd.get("base", 0)
        return out

    def slot_event(self, event):
        self.bench.slot_log.append((event["slot"], event["gen"], event["kind"]))
        return super().slot_event(event)


class AllocBench(PipeBench):

    def __init__(self, dut, seed):
        self.forks = []
        self.race_log = []
        self.slot_log = []
        super().__init__(dut, seed)
        self.next_op = (FIRST_SPARE_GROUP, 0)
        self.created = set()

    def clear(self):
        super().clear()
        self.model = AllocModel(self.ctrl_room, self.retries, self)

    def compare(self, name, queue, got):
        if name.startswith("decision") and queue:
            for fork in self.forks:
                if queue[0] is fork.out.dec:
                    self.forks.remove(fork)
                    taken = got["action"] != m.DROP
                    self.race_log.append((fork.cycle, taken))
                    if taken:
                        self.take_fork(fork)
                        queue[0] = fork.alt_out.dec
                    break
        return super().compare(name, queue, got)

    def take_fork(self, fork):
        """Replace the NACK outcome of a header with its allocation outcome.

        Sends, arms, faults and responses leave in the decision's cycle, so
        older ones are gone and the new ones go to the front. Control packets
        are queued, so they take the place of the NACK.
        """
        out, alt_out = fork.out, fork.alt_out
        self.model = fork.alt
        for name, queue in (("send", self.expect_send), ("arm", self.expect_arm),
                            ("fault", self.expect_fault), ("rsp", self.expect_rsp)):
            old, new = getattr(out, name), getattr(alt_out, name)
            if old is not None:
                queue.remove(old)
            if new is not None:
                queue.appendleft(new)
        items = list(self.expect_ctrl)
        index = next((i for i, packet in enumerate(items) if packet is out.ctrl[0]), len(items)) \
            if out.ctrl else len(items)
        items = [packet for packet in items if not any(packet is old for old in out.ctrl)]
        items[index:index] = alt_out.ctrl
        self.expect_ctrl.clear()
        self.expect_ctrl.extend(items)
        self.model_counts.subtract(out.counts)
        self.model_counts.update(alt_out.counts)
        if alt_out.alloc is not None:
            self.log_alloc(alt_out.alloc, fork.cycle)

        # Group checks that the header owes, due a fixed time after its grant
        due = fork.cycle + CHECK_DELAY
        for _ in range(fork.checks):
            self.check_due.remove(due)
        for _ in range(fork.alt_checks):
            self.check_due.append(due)
        self.check_due = deque(sorted(self.check_due))

    # --------------------------------------------------------------------------
    # Spare operations, each in its own window entry of a two-child root group
    # --------------------------------------------------------------------------

    def fresh_op(self):
        gid, seq = self.next_op
        self.next_op = (gid, seq + 1) if seq + 1 < m.WINDOW else (gid + 1, 0)
        assert gid <= LAST_SPARE_GROUP, "spare groups used up"
        return gid, seq

    async def create_spares(self, count):
        gid, _ = self.next_op
        for index in range(gid, gid + (count + m.WINDOW - 1) // m.WINDOW + 1):
            if index <= LAST_SPARE_GROUP and index not in self.created:
                self.created.add(index)
                self.create(index, mask(0, 1), root=True)
        await self.settle()

    async def open_ops(self, count):
        """Open count operations in COLLECT, each holding one slot."""
        await self.create_spares(count)
        opened = []
        for index in range(count):
            gid, seq = self.fresh_op()
            self.contribute(gid, seq, 0, port=index % PORTS)
            opened.append((gid, seq))
        await self.settle()
        return opened

    async def abort_ops(self, opened):
        """Poison each operation, which aborts it and frees its slot."""
        for index, (gid, seq) in enumerate(opened):
            slot, gen = self.slot_of(gid, seq)
            self.poison(index % BANKS, slot, gen)
        await self.settle()

    def free_count(self):
        return len(self.model.free_list)


async def new_bench(dut):
    bench = AllocBench(dut, SEED)
    await bench.start()
    return bench


def decisions_since(bench, start):
    return [dec for _, _, dec in bench.decisions[start:]]


# ==============================================================================
# Allocation with the free list nearly empty
# ==============================================================================

@cocotb.test()
async def test_alloc_near_empty(dut):
    """Allocations one, two and three cycles apart with one to four slots left."""
    bench = await new_bench(dut)
    held = await bench.open_ops(m.SLOTS - 4)
    assert bench.free_count() == 4

    bursts = 0
    for free in (1, 2, 3, 4):
        extra = await bench.open_ops(4 - free)
        assert bench.free_count() == free
        for spacing in (1, 2, 3):
            for pattern in ("opens", "mixed"):
                await bench.create_spares(free + 2)
                start = len(bench.decisions)
                opened = []
                for index in range(free + 2):
                    gid, seq = bench.fresh_op()
                    bench.contribute(gid, seq, 0, port=index % PORTS)
                    opened.append((gid, seq))
                    if pattern == "mixed" and index % 2:
                        # A duplicate of an open operation between two opens
                        dup_gid, dup_seq = held[index]
                        bench.contribute(dup_gid, dup_seq, 0, port=(index + 1) % PORTS)
                    await bench.cycles(spacing)
                await bench.settle()
                taken = [(gid, seq) for gid, seq in opened
                         if bench.model.group(gid).entries[seq % m.WINDOW].state == m.COLLECT]
                granted = sum(dec["action"] != m.DROP for dec in decisions_since(bench, start))
                assert len(taken) == free, f"{len(taken)} opened with {free} free"
                assert granted == free, f"{granted} slots granted with {free} free"
                assert bench.free_count() == 0
                await bench.abort_ops(taken)
                assert bench.free_count() == free, "aborted slots did not return"
                bursts += 1
        await bench.abort_ops(extra)

    # Slots come back in the middle of a burst that takes every free slot, so
    # the prefetch refills while it is being emptied
    await bench.abort_ops(held[:8])
    for spacing in (1, 2, 3):
        count = bench.free_count()
        await bench.create_spares(count)
        returned = held[4 + 4 * spacing: 8 + 4 * spacing]
        opened = []
        for index in range(count):
            gid, seq = bench.fresh_op()
            bench.contribute(gid, seq, 0, port=index % PORTS)
            opened.append((gid, seq))
            if index == 2:
                for bank, (dead_gid, dead_seq) in enumerate(returned):
                    slot, gen = bench.slot_of(dead_gid, dead_seq)
                    bench.poison(bank, slot, gen)
            await bench.cycles(spacing)
        await bench.settle()
        states = [bench.model.group(gid).entries[seq % m.WINDOW].state for gid, seq in opened]
        assert states == [m.COLLECT] * count, f"not every free slot was granted: {states}"
        await bench.abort_ops(opened)
    bench.dut._log.info(f"{bursts} bursts near an empty free list")
    bench.finish(minimum_decisions=m.SLOTS)


@cocotb.test()
async def test_alloc_meets_release(dut):
    """A contribution that meets the release of the last slot gets it or a NACK."""
    bench = await new_bench(dut)
    bench.done_policy = lambda send: (3, {})
    await bench.open_ops(m.SLOTS - 1)
    root = 1010
    bench.create(root, mask(5), root=True)
    await bench.settle()

    seq = 0
    spare_group = 900
    offsets = list(range(0, 26))
    outcome = {}
    for offset in offsets:
        # The root's only child completes seq at once, which takes the last slot
        bench.contribute(root, seq, 5)
        await bench.settle()
        assert bench.model.group(root).entries[seq % m.WINDOW].state == m.RETAIN
        assert bench.free_count() == 0
        slot, _ = bench.slot_of(root, seq)

        # A new group per trial, so the operation opens at its base
        gid, op_seq = spare_group, 0
        bench.create(gid, mask(0, 1), root=True)
        await bench.settle()
        spare_group += 1

        # Release the slot by its retention expiry, and offer a new operation
        bench.model.race_slot = slot
        forks = len(bench.race_log)
        start = len(bench.decisions)
        bench.expire_retention(root, seq)
        await bench.cycles(offset)
        bench.contribute(gid, op_seq, 0)
        await bench.settle()
        bench.model.race_slot = None
        dec = decisions_since(bench, start)[-1]
        outcome[offset] = dec["action"] != m.DROP
        if outcome[offset]:
            assert dec["slot"] == slot
            await bench.abort_ops([(gid, op_seq)])
        assert bench.free_count() == 1
        seq += 1
        if offset == offsets[-1]:
            assert len(bench.race_log) == forks, "the last offset should not be a race"

    bench.dut._log.info("offset, slot taken: " + ", ".join(
        f"{offset} {int(taken)}" for offset, taken in outcome.items()))
    assert not outcome[0], "a contribution with the release not yet granted got a slot"
    assert outcome[offsets[-1]], "a contribution long after the return got no slot"
    first = min(offset for offset, taken in outcome.items() if taken)
    assert all(outcome[offset] for offset in offsets if offset >= first), \
        f"outcomes not monotonic in the offset: {outcome}"
    races = [taken for _, taken in bench.race_log]
    assert True in races and False in races, f"both outcomes not seen in the races: {races}"
    bench.finish(minimum_decisions=m.SLOTS)


# ==============================================================================
# Allocation at the return boundary
# ==============================================================================

# Cycles from the grant of the event that lets the last slot go to the first
# header grant that gets it, and from the send-done that ends a slot's last
# send when that send was still outstanding at the release
RETURN_GAP      = 14
RETURN_GAP_DONE = 7


class BoundaryModel(AllocModel):
    """Allocation model that logs the cycle of every grant it is given."""

    def header(self, hdr):
        self.bench.grants.append((self.bench.cycle, "header", hdr["group"]))
        return super().header(hdr)

    def timer(self, event):
        self.bench.grants.append((self.bench.cycle, "timer", event["group"]))
        return super().timer(event)

    def done(self, done):
        self.bench.grants.append((self.bench.cycle, "done", done["group"]))
        return super().done(done)


class BoundaryBench(AllocBench):

    def __init__(self, dut, seed):
        self.grants = []
        self.hold_multicast = False
        super().__init__(dut, seed)

    def clear(self):
        super().clear()
        self.model = BoundaryModel(self.ctrl_room, self.retries, self)

    def granted(self, kind, gid, since):
        cycles = [cycle for cycle, what, group in self.grants[since:] if (what, group) == (kind, gid)]
        assert len(cycles) == 1, f"{kind} of group {gid} granted {len(cycles)} times"
        return cycles[0]


@cocotb.test()
async def test_alloc_boundary(dut):
    """The last slot goes to a header granted 14 cycles after its release, or 7 after a late send-done."""
    bench = BoundaryBench(dut, SEED)
    await bench.start()
    root = 1010
    held = []

    def done_policy(send):
        if send["group"] == root and bench.hold_multicast:
            held.append(send)
            return None
        return 3, {}

    bench.done_policy = done_policy
    await bench.open_ops(m.SLOTS - 1)
    bench.create(root, mask(5), root=True)
    await bench.settle()

    trials = [("retention", offset) for offset in range(23)]
    trials += [("send-done", offset) for offset in range(15)]
    seen = []
    for seq, (release, offset) in enumerate(trials):
        gid = 900 + seq

        # The root's only child completes seq, which takes the last slot
        bench.hold_multicast = release == "send-done"
        held.clear()
        bench.contribute(root, seq, 5)
        bench.create(gid, mask(0, 1), root=True)
        await bench.settle()
        assert bench.model.group(root).entries[seq % m.WINDOW].state == m.RETAIN
        assert bench.free_count() == 0
        slot, _ = bench.slot_of(root, seq)

        # Retention expiry lets the slot go, at once or at its multicast's send-done
        since = len(bench.grants)
        if release == "send-done":
            assert len(held) == 1 and held[0]["kind"] == m.ROOT_MCAST
            bench.expire_retention(root, seq)
            await bench.settle()
            assert bench.free_count() == 0, "slot returned with its multicast outstanding"
            since = len(bench.grants)
            done = dict(kind=held[0]["kind"], slot=held[0]["slot"], gen=held[0]["gen"], group=root,
                        seq=held[0]["seq"], sent=1, poisoned=0, flags=0)
            bench.model.race_slot = slot
            bench.done_queue.append(done)
        else:
            bench.model.race_slot = slot
            bench.expire_retention(root, seq)

        # New operation offered offset cycles later
        start = len(bench.decisions)
        await bench.cycles(offset)
        bench.contribute(gid, 0, 0)
        await bench.settle()
        bench.model.race_slot = None
        freed = bench.granted("done" if release == "send-done" else "timer", root, since)
        gap = bench.granted("header", gid, since) - freed
        dec = decisions_since(bench, start)[-1]
        taken = dec["action"] != m.DROP
        seen.append((release, offset, gap, taken))

        # Slot back in the free list for the next trial
        if taken:
            assert dec["slot"] == slot
            await bench.abort_ops([(gid, 0)])
        assert bench.free_count() == 1

    for release in ("retention", "send-done"):
        bench.dut._log.info(f"{release}: gap, slot taken: " + ", ".join(
            f"{gap} {int(taken)}" for kind, _, gap, taken in seen if kind == release))

    # Exactly the boundary, with both sides of it tried
    wrong = []
    for release, boundary in (("retention", RETURN_GAP), ("send-done", RETURN_GAP_DONE)):
        gaps = {gap for kind, _, gap, _ in seen if kind == release}
        assert {boundary - 1, boundary} <= gaps, f"{release}: gaps {sorted(gaps)} miss the boundary"
        wrong += [(kind, offset, gap, taken) for kind, offset, gap, taken in seen
                  if kind == release and taken != (gap >= boundary)]
    assert not wrong, ("outcome against the boundary (release, offset, gap, taken): "
                       + "; ".join(map(str, wrong)))
    bench.finish(minimum_decisions=m.SLOTS)


# ==============================================================================
# Poison events
# ==============================================================================

@cocotb.test()
async def test_poison_burst(dut):
    """Poison in every bank for many slots at once, and every event is handled."""
    bench = await new_bench(dut)
    opened = await bench.open_ops(64)
    targets = [bench.slot_of(gid, seq) for gid, seq in opened]

    # Sixteen events per bank, four a cycle, plus the same slot from two banks
    # in one cycle and again a cycle later
    for index, (slot, gen) in enumerate(targets[:60]):
        bench.poison(index % BANKS, slot, gen)
    slot, gen = targets[60]
    bench.poison(0, slot, gen, delay=20)
    bench.poison(1, slot, gen, delay=20)
    bench.poison(2, slot, gen, delay=21)
    for bank, (slot, gen) in enumerate(targets[61:64]):
        bench.poison(bank, slot, gen, delay=40)
    await bench.settle()

    seen = {(slot, gen) for slot, gen, kind in bench.slot_log if kind == m.SLOT_POISON}
    missing = [target for target in targets if target not in seen]
    assert not missing, f"poison events lost: {missing}"
    aborted = sum(bench.model.group(gid).entries[seq % m.WINDOW].state == m.ABORTED
                  for gid, seq in opened)
    assert aborted == len(opened), f"{aborted} of {len(opened)} operations aborted"
    bench.finish(minimum_decisions=64)


@cocotb.test()
async def test_poison_meets_reallocation(dut):
    """Poison of a reallocated slot near its owner write, against the owner at the lookup."""
    bench = await new_bench(dut)
    await bench.open_ops(m.SLOTS - 1)
    victim = await bench.open_ops(1)
    await bench.abort_ops(victim)
    assert bench.free_count() == 1
    slot, _ = bench.model.free_list[0]

    # The only free slot is taken by a new operation, and a poison event of
    # its new generation comes a few cycles before or after the header
    outcomes = []
    for delay in range(12):
        await bench.create_spares(1)
        gid, seq = bench.fresh_op()
        _, gen = bench.model.free_list[0]
        bench.contribute(gid, seq, 0, port=delay % PORTS)
        bench.poison(delay % BANKS, slot, gen, delay=delay)
        await bench.settle()
        entry = bench.model.group(gid).entries[seq % m.WINDOW]
        assert entry.slot == slot
        outcomes.append(entry.state == m.ABORTED)
        if entry.state != m.ABORTED:
            await bench.abort_ops([(gid, seq)])
        assert bench.free_count() == 1

    bench.dut._log.info(f"delay, new owner poisoned: {list(enumerate(map(int, outcomes)))}; "
                        f"{bench.stale_owner_lookups} lookups before the owner write")
    assert bench.stale_owner_lookups, "no poison lookup fell between the grant and the owner write"
    assert True in outcomes and False in outcomes, f"both owners not seen: {outcomes}"
    bench.finish(minimum_decisions=m.SLOTS)


# ==============================================================================
# Window base of a create
# ==============================================================================

async def create_with_base(bench, gid, base, children, quota=0):
    bench.cmd_queue.append(dict(kind=m.CREATE, group=gid, children=children, parent_port=63,
                                up_rank=5, root=1, dtype=m.FP32, op=m.SUM, quota=quota,
                                base=base))


@cocotb.test()
async def test_create_base_wrap(dut):
    """A create with base 65,530, headers right behind it, and operations across the wrap."""
    layout = f.CMD
    f.CMD = CMD_WITH_BASE
    try:
        bench = await new_bench(dut)
        bench.done_policy = lambda send: (4, {})

        # Headers one cycle behind the create see the new base
        await create_with_base(bench, 3, 65530, mask(1, 2))
        for seq, port in ((65530, 0), (65529, 1), (2, 2), (1, 3)):
            bench.contribute(3, seq, 1, port=port)
        await bench.settle()
        group = bench.model.group(3)
        assert group.base == 65530
        assert group.entries[65530 % m.WINDOW].state == m.COLLECT
        assert group.entries[1 % m.WINDOW].state == m.COLLECT

        # Complete sixteen operations across the wrap, each releasing s - 4
        for seq in range(65530, 65530 + 16):
            for rank in (1, 2):
                bench.contribute(3, seq % 65536, rank)
            await bench.settle()
        assert bench.model.group(3).base == (65530 + 12) % 65536

        # Stale and past-window headers on both sides of the wrapped base
        for seq in (65535, 65530, 65530 + 20, 65530 + 19):
            bench.contribute(3, seq % 65536, 1)
        await bench.settle()

        # Each header distance in turn comes one cycle behind the create, so
        # the window test against a base that is not yet written is covered
        distances = (0, 7, 8, 65535)
        gid = 4
        for base in (65535, 0x8000, 7):
            for first in distances:
                await create_with_base(bench, gid, base, mask(9))
                bench.contribute(gid, (base + first) % 65536, 9, port=0)
                await bench.settle()
                for port, distance in enumerate(distances):
                    bench.contribute(gid, (base + distance) % 65536, 9, port=port)
                await bench.settle()
                gid += 1
        bench.finish(minimum_decisions=80)
    finally:
        f.CMD = layout


# ==============================================================================
# Free list wrap
# ==============================================================================

@dataclass
class BookOp:
    state: int = m.COLLECT
    arrived: set = field(default_factory=set)


@dataclass
class BookGroup:
    children: tuple
    parent_port: int
    root: bool
    quota: int
    state: int = m.ACTIVE
    base: int = 0
    held: int = 0
    nacks: int = 0
    ops: dict = field(default_factory=dict)

    def in_window(self, seq):
        return self.base <= seq < self.base + m.WINDOW

    def may_open(self, seq):
        """A child contributes to s + 4 only after it has the result of s."""
        older = self.ops.get(seq - m.WINDOW // 2)
        return self.in_window(seq) and (seq - m.WINDOW // 2 < self.base
                                        or older is not None and older.state in
                                        (m.RETAIN, m.RELEASED))


class QuotaBook:
    """Quotas, the shared pool and the windows of the ring test's groups,
    kept from the rules of Groups and Operations alone and fed in the order
    in which the pipeline grants its events.

    Only the traffic of the ring test is covered, so anything else is kept
    as a stray and fails the test. Sequence numbers stay below 65,536.
    """

    def __init__(self):
        self.groups = {}
        self.verdicts = deque()
        self.statuses = []
        self.in_flight = set()
        self.strays = []
        self.allocs = 0
        self.nacks = 0
        self.releases = 0
        self.retention_ends = 0

    def live(self):
        return [group for group in self.groups.values() if group.state != m.FREE]

    def pool_left(self):
        reserved = sum(group.quota for group in self.live())
        taken = sum(max(0, group.held - group.quota) for group in self.live())
        return m.SLOTS - reserved - taken

    def has_room(self, group):
        return group.held < group.quota or self.pool_left() > 0

    def release(self, group, seq):
        group.ops[seq].state = m.RELEASED
        group.held -= 1
        self.releases += 1

    def advance(self, group):
        while group.ops.get(group.base, BookOp()).state == m.RELEASED:
            del group.ops[group.base]
            group.base += 1

    # Commands and timers
    def command(self, cmd):
        gid = cmd["group"]
        group = self.groups.get(gid)
        status = m.OK
        if cmd["kind"] == m.CREATE:
            if group is not None and group.state != m.FREE:
                status = m.EXISTS if group.state == m.ACTIVE else m.CLOSING_STATUS
            elif cmd["quota"] > self.pool_left():
                status = m.NO_QUOTA
            else:
                children = tuple(rank for rank in range(64) if (cmd["children"] >> rank) & 1)
                self.groups[gid] = BookGroup(children, cmd["parent_port"], bool(cmd["root"]),
                                             cmd["quota"])
        elif cmd["kind"] == m.DESTROY and group is not None and group.state == m.ACTIVE:
            group.state = m.CLOSING
        else:
            self.strays.append(cmd)
        self.statuses.append(status)

    def timer(self, event):
        group = self.groups.get(event["group"])
        if group is None:
            self.strays.append(event)
        elif event["kind"] == m.TIMER_RETENTION:
            operation = group.ops.get(event["seq"])
            if operation is not None and operation.state == m.RETAIN:
                self.release(group, event["seq"])
                self.retention_ends += 1
                self.advance(group)
        elif event["kind"] == m.TIMER_GROUP and event["seq"] == m.CLOSED_MARKER \
                and group.state == m.CLOSING and not group.ops:
            group.state = m.FREE
        else:
            self.strays.append(event)

    # Headers
    def header(self, hdr):
        gid, seq, rank = hdr["group"], hdr["seq"], hdr["rank"]
        group = self.groups.get(gid)
        verdict = "stray"
        if group is None or group.state != m.ACTIVE or not group.in_window(seq):
            pass
        elif hdr["opcode"] == m.CONTRIBUTION and not hdr["down"]:
            self.in_flight.discard((gid, seq, rank))
            operation = group.ops.get(seq)
            if operation is None:
                if self.has_room(group):
                    verdict = "alloc"
                    group.held += 1
                    self.allocs += 1
                    group.ops[seq] = BookOp()
                    self.arrive(group, seq, rank)
                else:
                    verdict = "nack"
                    group.nacks += 1
                    self.nacks += 1
            elif operation.state == m.COLLECT and rank not in operation.arrived:
                verdict = "merge"
                self.arrive(group, seq, rank)
        elif hdr["opcode"] == m.RESULT and hdr["down"]:
            self.in_flight.discard((gid, seq, "result"))
            operation = group.ops.get(seq)
            if operation is not None and operation.state == m.UPWAIT:
                verdict = "store"
                operation.state = m.RETAIN
        if verdict == "stray":
            self.strays.append(hdr)
        self.verdicts.append((verdict, gid, seq))

    def arrive(self, group, seq, rank):
        operation = group.ops[seq]
        operation.arrived.add(rank)
        if len(operation.arrived) < len(group.children):
            return
        operation.state = m.RETAIN if group.root else m.UPWAIT

        # Every child has the result of s - 4
        older = seq - m.WINDOW // 2
        if older >= group.base:
            if older not in group.ops:
                group.ops[older] = BookOp(m.RELEASED)
            elif group.ops[older].state == m.RETAIN:
                self.release(group, older)
        self.advance(group)


class BookModel(m.PipeModel):
    """Table model that hands every granted event to the book first."""

    def __init__(self, ctrl_room, retries, book):
        super().__init__(ctrl_room, retries)
        self.book = book

    def header(self, hdr):
        self.book.header(hdr)
        return super().header(hdr)

    def timer(self, event):
        self.book.timer(event)
        return super().timer(event)

    def command(self, cmd):
        self.book.command(cmd)
        return super().command(cmd)


class RingBench(PipeBench):
    """Checks every decision against the book and keeps slot ownership as
    the decision and free ports show it."""

    def __init__(self, dut, seed):
        self.book = QuotaBook()
        super().__init__(dut, seed)
        self.owned = {}
        self.op_slot = {}
        self.free_gen = {}
        self.alloc_counts = [0] * m.SLOTS
        self.freed = 0

    def clear(self):
        super().clear()
        self.model = BookModel(self.ctrl_room, self.retries, self.book)

    def compare(self, name, queue, got):
        if name.startswith("decision"):
            self.check_decision(got)
        return super().compare(name, queue, got)

    def check_decision(self, got):
        if not self.book.verdicts:
            self.error(f"decision {got} with no header granted")
            return
        verdict, gid, seq = self.book.verdicts.popleft()
        slot = got["slot"]
        if verdict == "alloc":
            if got["action"] != m.MERGE:
                self.error(f"{gid}/{seq} got no slot with room in its quota or the pool")
                return
            if slot in self.owned:
                self.error(f"slot {slot} handed to {gid}/{seq} while {self.owned[slot]} owns it")
            if slot in self.free_gen and got["gen"] != self.free_gen[slot]:
                self.error(f"slot {slot} handed out with generation {got['gen']}, "
                           f"freed with {self.free_gen[slot]}")
            self.owned[slot] = (gid, seq)
            self.op_slot[(gid, seq)] = slot
            self.alloc_counts[slot] += 1
        elif verdict == "nack":
            if got["action"] != m.DROP:
                self.error(f"slot {slot} handed to {gid}/{seq} with its quota and the pool used up")
        elif verdict in ("merge", "store"):
            if got["action"] == m.DROP or self.op_slot.get((gid, seq)) != slot:
                self.error(f"{gid}/{seq} merged into slot {slot}, allocated "
                           f"{self.op_slot.get((gid, seq))}")

    def check_bank_free(self, free):
        slot = free["slot"]
        if self.owned.pop(slot, None) is None:
            self.error(f"slot {slot} freed while no operation owns it")
        self.free_gen[slot] = free["gen"]
        self.freed += 1
        super().check_bank_free(free)

    def no_slot_nacks(self):
        return sum(packet["opcode"] == m.NACK and packet["nack_reason"] == m.NACK_NO_SLOT
                   for _, packet in self.ctrl_log)

    # --------------------------------------------------------------------------
    # Stimulus from the book's view of each group
    # --------------------------------------------------------------------------

    def missing(self, gid, seq):
        group = self.book.groups[gid]
        operation = group.ops.get(seq)
        arrived = operation.arrived if operation is not None else set()
        return [rank for rank in group.children
                if rank not in arrived and (gid, seq, rank) not in self.book.in_flight]

    def send(self, gid, seq, ranks):
        for rank in ranks:
            self.contribute(gid, seq, rank)
            self.book.in_flight.add((gid, seq, rank))

    def send_result(self, gid, seq):
        if (gid, seq, "result") not in self.book.in_flight:
            self.from_parent(gid, seq, m.RESULT, parent_port=self.book.groups[gid].parent_port)
            self.book.in_flight.add((gid, seq, "result"))

    def end_retention(self, gid, seq):
        if (gid, seq) in self.retention_armed:
            self.expire_retention(gid, seq)

    def queued(self):
        return sum(len(queue) for queue in self.hdr_queue) + len(self.timer_queue)

    def stop_on_errors(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[:3]}"


@cocotb.test()
async def test_free_ring_wrap(dut):
    """Every slot through the free list at least twice, with quotas and the shared pool."""
    bench = RingBench(dut, SEED)
    await bench.start()
    book = bench.book
    rng = random.Random(SEED)

    # A spare group can hold only a window of its quota, so 192 slots always
    # stay in the free list. A no-slot NACK can then come only from the quota
    # rule, never from a slot still on its way back to the ring.
    gids = iter(rng.sample(range(1024), 73))
    classes = {"spare": [], "mixed": [], "pool": [], "full": []}

    def create(kind, quota):
        gid = next(gids)
        children = rng.sample(range(63), rng.randint(2, 3))
        root = len(classes[kind]) % 2 == 0
        bench.create(gid, mask(*children), parent_port=63, root=root, quota=quota)
        classes[kind].append(gid)

    for _ in range(8):
        create("spare", 32)
    for _ in range(16):
        create("mixed", 6)
    for _ in range(40):
        create("pool", 0)
    await bench.settle()
    assert book.pool_left() == 160

    # Churn
    active = classes["spare"] + classes["mixed"] + classes["pool"]
    steps = 0
    peak = 0
    while book.allocs <= 2 * m.SLOTS + 256 or min(bench.alloc_counts) < 2:
        bench.stop_on_errors()
        steps += 1
        assert steps < 60000, (f"{book.allocs} allocations, slots seen fewer than twice: "
                               f"{[s for s, n in enumerate(bench.alloc_counts) if n < 2][:20]}")
        while bench.queued() > 6:
            await bench.cycles(1)
        gid = rng.choice(active)
        group = book.groups[gid]
        choice = rng.random()
        if choice < 0.75:
            seqs = [seq for seq in range(group.base, group.base + m.WINDOW)
                    if group.may_open(seq) and bench.missing(gid, seq)
                    and (seq not in group.ops or group.ops[seq].state == m.COLLECT)]
            # Opening comes first, so the windows fill and the pool runs out
            idle = [seq for seq in seqs if seq not in group.ops]
            if seqs:
                seq = idle[0] if idle and rng.random() < 0.7 else rng.choice(seqs)
                ranks = bench.missing(gid, seq)
                bench.send(gid, seq, rng.sample(ranks, 1 if rng.random() < 0.7 else len(ranks)))
        elif choice < 0.96:
            waiting = [seq for seq, operation in group.ops.items()
                       if operation.state == m.UPWAIT]
            if waiting:
                bench.send_result(gid, min(waiting))
        else:
            retained = [seq for seq, operation in group.ops.items()
                        if operation.state == m.RETAIN]
            if retained:
                bench.end_retention(gid, min(retained))
        await bench.cycles(rng.randint(0, 2))
        peak = max(peak, m.SLOTS - len(bench.model.free_list))
    churn = book.allocs
    nacks = {kind: sum(book.groups[gid].nacks for gid in classes[kind]) for kind in classes}
    dut._log.info(f"churn: {steps} steps, {churn} allocations, {book.retention_ends} "
                  f"retention ends, no-slot NACKs {nacks}, fewest allocations of a slot "
                  f"{min(bench.alloc_counts)}, most slots out {peak}, cycle {bench.cycle}")

    # Drain every window, opening what a NACK left behind
    for _ in range(200):
        await bench.settle()
        bench.stop_on_errors()
        if not any(group.ops for group in book.live()):
            break
        for gid in active:
            group = book.groups[gid]
            top = max(group.ops) if group.ops else group.base - 1
            for seq in range(group.base, top + 1):
                operation = group.ops.get(seq)
                if operation is None or operation.state == m.COLLECT:
                    if group.may_open(seq):
                        bench.send(gid, seq, bench.missing(gid, seq))
                elif operation.state == m.UPWAIT:
                    bench.send_result(gid, seq)
                elif operation.state == m.RETAIN:
                    bench.end_retention(gid, seq)
    await bench.settle()
    bench.stop_on_errors()
    assert not any(group.ops for group in book.live()), "windows did not drain"

    # None lost
    free_count = bench.dut.u_slot.u_slot_check.pool.value.to_unsigned()
    assert not bench.owned, f"slots never freed: {bench.owned}"
    assert len(bench.model.free_list) == m.SLOTS and free_count == m.SLOTS, \
        f"free list holds {free_count}, model {len(bench.model.free_list)}"
    assert book.releases == book.allocs == bench.freed == len(bench.returns), \
        (f"{book.allocs} allocations, {book.releases} releases, {bench.freed} frees, "
         f"{len(bench.returns)} returns")
    assert churn > 2 * m.SLOTS and min(bench.alloc_counts) >= 2
    assert nacks["spare"] == 0 and nacks["mixed"] and nacks["pool"], \
        f"pool not exhausted for both kinds of group: {nacks}"

    # Spare groups close and give their quota back to the pool
    for gid in classes["spare"]:
        bench.destroy(gid)
    await bench.settle()
    for gid in classes["spare"]:
        bench.expire_group(gid)
    await bench.settle()
    assert all(book.groups[gid].state == m.FREE for gid in classes["spare"])
    assert book.pool_left() == m.SLOTS - 96

    # Fill every slot: four results held and four operations open per group
    for _ in range(8):
        create("full", 8)
    last = next(gids)
    bench.create(last, mask(62), root=True)
    await bench.settle()
    filled = classes["mixed"] + classes["pool"] + classes["full"]
    nacks_before = book.nacks
    for gid in filled:
        group = book.groups[gid]
        for seq in range(group.base, group.base + 4):
            bench.send(gid, seq, bench.missing(gid, seq))
    await bench.settle()
    for gid in filled:
        group = book.groups[gid]
        for seq in range(group.base, group.base + 4):
            if not group.root:
                bench.send_result(gid, seq)
    await bench.settle()
    for gid in filled:
        group = book.groups[gid]
        for seq in range(group.base + 4, group.base + m.WINDOW):
            bench.send(gid, seq, [group.children[0]])
    await bench.settle()
    bench.stop_on_errors()
    assert book.nacks == nacks_before, "NACK while filling the slots"
    assert sorted(bench.owned) == list(range(m.SLOTS)), f"{len(bench.owned)} slots filled"
    assert book.pool_left() == 0

    # With every slot held, a group without quota is refused
    bench.send(last, 0, [62])
    await bench.settle()
    assert book.nacks == nacks_before + 1 and book.groups[last].nacks == 1

    # Counts at the ports
    assert bench.dut_counts["nack_no_slot"] == book.nacks == bench.no_slot_nacks(), \
        (f"no-slot NACKs: counter {bench.dut_counts['nack_no_slot']}, packets "
         f"{bench.no_slot_nacks()}, expected {book.nacks}")
    assert not book.strays, f"traffic outside the book: {book.strays[:5]}"
    assert book.statuses == [rsp["status"] for rsp in bench.responses]
    dut._log.info(f"{book.allocs} allocations, {book.nacks} no-slot NACKs, "
                  f"{bench.cycle} cycles")
    bench.finish(minimum_decisions=2 * m.SLOTS)
