# ==============================================================================
# test_alloc.py : slot allocation, poison events and the create base
# ==============================================================================

import copy
import os
from collections import deque
from dataclasses import dataclass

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
