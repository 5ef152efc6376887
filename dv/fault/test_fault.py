# ==============================================================================
# test_fault.py : fault queue, interrupt and counter tests
# ==============================================================================

import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

from fault_model import (BANK_PULSES, COUNTER_MASK, COUNTERS, EGRESS_PULSES, INGRESS_PULSES,
                         PIPE_PULSES, PORTS, PULSE_WIDTHS, BANKS, QUEUE_DEPTH, RECORD_W,
                         FaultModel, Record, pack_array, pack_pulses)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# A counter read may see the count of any of these recent cycles
READ_WINDOW = 4


def random_record(rng):
    return Record(kind=rng.randint(1, 14), group=rng.getrandbits(10), seq=rng.getrandbits(16),
                  slot=rng.getrandbits(9), rank=rng.getrandbits(6))


# ==============================================================================
# Bench
# ==============================================================================

class FaultBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = FaultModel()
        self.waiting = [deque() for _ in range(PORTS)]
        self.offered = [None] * PORTS
        self.snapshots = deque(maxlen=READ_WINDOW + 2)
        self.last_index = 0
        self.irq_enable = 0
        self.handshakes = [0] * PORTS
        self.pipe_waits = 0

    async def start(self):
        # Reset goes low before the first evaluation, because from a random
        # start Verilator can see a rising clock edge at time 0
        self.dut.i_rst_n.set(Immediate(0))
        Clock(self.dut.i_clk, 2, unit="ns").start()
        await self.reset(4)

    def drive_idle(self):
        dut = self.dut
        dut.i_ing_fault_valid.value = 0
        dut.i_ing_fault.value = 0
        dut.i_ing_fault_lost.value = 0
        dut.i_pipe_fault_valid.value = 0
        dut.i_pipe_fault.value = 0
        dut.i_ingress_count.value = 0
        dut.i_bank_count.value = 0
        dut.i_pipe_count.value = 0
        dut.i_egress_count.value = 0
        dut.i_pop.value = 0
        dut.i_counter_index.value = 0
        dut.i_irq_enable.value = self.irq_enable

    async def reset(self, cycles):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.drive_idle()
        dut.i_ing_fault_lost.value = (1 << PORTS) - 1
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            self.drive_idle()

            # Records offered or lost during reset must not be taken or counted
            dut.i_ing_fault_valid.value = (1 << PORTS) - 1
            dut.i_ing_fault_lost.value = (1 << PORTS) - 1
            dut.i_pipe_fault_valid.value = self.rng.getrandbits(1)
            await ReadOnly()
            assert int(dut.o_irq.value) == 0, "interrupt high during reset"
            assert int(dut.o_ing_fault_ready.value) == 0, "ingress ready during reset"
            assert int(dut.o_overflow.value) == 0, "overflow count held through reset"
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.drive_idle()
        self.model = FaultModel()
        self.waiting = [deque() for _ in range(PORTS)]
        self.offered = [None] * PORTS
        self.snapshots.clear()
        self.snapshots.append(list(self.model.counts))

    async def cycle(self, pipe_record=None, pop=False, pulses=None, index=None, falling=True,
                    lost=0):
        """Drive one cycle, check every output against the model, then advance it.
        lost has a bit set for every ingress queue that loses a record this cycle."""
        dut = self.dut
        model = self.model
        if falling:
            await FallingEdge(dut.i_clk)

        # Ingress offers
        for port in range(PORTS):
            if self.offered[port] is None and self.waiting[port]:
                self.offered[port] = self.waiting[port].popleft()
        ing_valid = [record is not None for record in self.offered]
        dut.i_ing_fault_valid.value = pack_array([int(valid) for valid in ing_valid], 1)
        dut.i_ing_fault.value = pack_array(
            [record.pack() if record else 0 for record in self.offered], RECORD_W)
        dut.i_ing_fault_lost.value = lost

        # Pipeline record, pop and interrupt enable
        dut.i_pipe_fault_valid.value = int(pipe_record is not None)
        dut.i_pipe_fault.value = pipe_record.pack() if pipe_record else 0
        pop = pop and bool(model.queue)
        dut.i_pop.value = int(pop)
        dut.i_irq_enable.value = self.irq_enable

        # Counter pulses and read index
        ingress, banks, pipe, egress = pulses or ([set()] * PORTS, [set()] * BANKS, set(), set())
        dut.i_ingress_count.value = pack_array(
            [pack_pulses(INGRESS_PULSES, p) for p in ingress], len(INGRESS_PULSES))
        dut.i_bank_count.value = pack_array(
            [pack_pulses(BANK_PULSES, p) for p in banks], len(BANK_PULSES))
        dut.i_pipe_count.value = pack_pulses(PIPE_PULSES, pipe)
        dut.i_egress_count.value = pack_pulses(EGRESS_PULSES, egress)
        index = self.rng.randrange(64) if index is None else index
        dut.i_counter_index.value = index

        await ReadOnly()

        # Queue, overflow and interrupt
        head_valid = int(dut.o_head_valid.value)
        assert head_valid == int(bool(model.queue)), "head valid differs from the model"
        if head_valid:
            head = Record.unpack(int(dut.o_head.value))
            assert head == model.queue[0], f"head {head} expected {model.queue[0]}"
        assert int(dut.o_level.value) == len(model.queue), "level differs from the model"
        assert int(dut.o_overflow.value) == model.overflow, "overflow count differs"
        assert int(dut.o_irq.value) == int(model.irq), "interrupt differs from the model"

        # Arbitration
        ready = int(dut.o_ing_fault_ready.value)
        expected = model.expected_ready()
        assert ready == expected, f"ingress ready {ready:04b} expected {expected:04b}"
        if pipe_record is not None and any(model.buffers):
            self.pipe_waits += 1

        # Counter read of the index presented last cycle
        value = int(dut.o_counter_value.value)
        if self.last_index < len(COUNTERS):
            allowed = {snapshot[self.last_index] for snapshot in self.snapshots}
        else:
            allowed = {0}
        assert value in allowed, (
            f"counter {self.last_index} read {value}, recent counts {sorted(allowed)}")
        self.last_index = index

        # Advance the model across the edge
        model.step(pipe_record, self.offered, ready, pop, bool(self.irq_enable), lost)
        for port in range(PORTS):
            if ready >> port & 1 and self.offered[port] is not None:
                self.offered[port] = None
                self.handshakes[port] += 1
        model.count(ingress, banks, pipe, egress)
        self.snapshots.append(list(model.counts))

    def random_pulses(self, density):
        rng = self.rng

        # A wide field takes any value it can hold
        def pick(names):
            return {name: rng.randint(1, (1 << PULSE_WIDTHS.get(name, 1)) - 1)
                    for name in names if rng.random() < density}

        return ([pick(INGRESS_PULSES) for _ in range(PORTS)], [pick(BANK_PULSES) for _ in range(BANKS)],
                pick(PIPE_PULSES), pick(EGRESS_PULSES))

    def ingress_pending(self):
        """Records still waiting at the bench or in the unit's ingress buffers."""
        return any(self.offered) or any(self.waiting) or any(self.model.buffers)

    async def drain(self):
        while self.model.queue or self.ingress_pending():
            await self.cycle(pop=True)

    async def read_all_counters(self):
        """Read every counter once the pulses have settled, when only one value fits."""
        for _ in range(READ_WINDOW + 2):
            await self.cycle()
        assert all(snapshot == self.model.counts for snapshot in self.snapshots)
        for index in range(len(COUNTERS)):
            await self.cycle(index=index)
        await self.cycle()


# ==============================================================================
# Tests
# ==============================================================================

@cocotb.test()
async def test_queue_order(dut):
    """Random records from every source with random pops keep their order."""
    bench = FaultBench(dut, SEED)
    await bench.start()
    rng = bench.rng
    bench.irq_enable = 1
    for phase in range(6):
        pipe_rate = (0.05, 0.3, 0.9, 0.0, 0.5, 0.2)[phase]
        ing_rate = (0.2, 0.5, 0.9, 0.9, 0.1, 0.6)[phase]
        pop_rate = (0.5, 0.3, 0.2, 0.9, 0.6, 0.1)[phase]
        for _ in range(600):
            for port in range(PORTS):
                if rng.random() < ing_rate / 2:
                    bench.waiting[port].append(random_record(rng))
            pipe = random_record(rng) if rng.random() < pipe_rate else None
            await bench.cycle(pipe_record=pipe, pop=rng.random() < pop_rate)
    await bench.drain()
    assert all(count > 100 for count in bench.handshakes), f"ports served {bench.handshakes}"
    assert bench.pipe_waits > 50, "the pipeline rarely met a waiting ingress record"


@cocotb.test()
async def test_overflow(dut):
    """A full queue loses the records of every source and counts each one."""
    bench = FaultBench(dut, SEED + 1)
    await bench.start()
    rng = bench.rng
    for _ in range(QUEUE_DEPTH + 40):
        await bench.cycle(pipe_record=random_record(rng))
    assert bench.model.overflow == 40
    for port in range(PORTS):
        bench.waiting[port].extend(random_record(rng) for _ in range(3))
    # Twelve ingress records need twelve cycles without a pipeline record
    for _ in range(100):
        if not bench.ingress_pending():
            break
        await bench.cycle(pipe_record=random_record(rng) if rng.random() < 0.3 else None)
    assert not bench.ingress_pending(), "ingress record held while full"
    assert int(dut.o_level.value) == QUEUE_DEPTH
    lost = bench.model.overflow
    assert lost >= 40 + 3 * PORTS, f"overflow {lost} after {3 * PORTS} ingress records"

    # A record and a pop in the same cycle both take effect, also when full
    for _ in range(30):
        await bench.cycle(pipe_record=random_record(rng), pop=True)
    assert bench.model.overflow == lost
    await bench.cycle(pop=True)
    for _ in range(12):
        await bench.cycle()
    await bench.drain()


async def overflow_traffic(bench, cycles, losses):
    """Keep the queue near full, and in about half the cycles that find it full
    send a record into it while every ingress queue loses one."""
    rng = bench.rng
    every_port = (1 << PORTS) - 1
    for _ in range(cycles):
        five = len(bench.model.queue) == QUEUE_DEPTH and rng.random() < 0.5
        if five:
            lost, pop = every_port, False
        else:
            lost = rng.getrandbits(PORTS) if rng.random() < 0.8 else 0
            pop = rng.random() < 0.3
        if rng.random() < 0.3:
            bench.waiting[rng.randrange(PORTS)].append(random_record(rng))

        # Without a pipeline record the arbiter grants a buffered ingress record
        ingress_waits = any(bench.model.buffers)
        send = rng.random() < 0.6 or (five and not ingress_waits)
        pipe = random_record(rng) if send else None

        before = bench.model.overflow
        await bench.cycle(pipe_record=pipe, pop=pop, lost=lost)
        step = (bench.model.overflow - before) & COUNTER_MASK
        losses[step, pipe is None] += 1


@cocotb.test()
async def test_overflow_five_sources(dut):
    """A full queue and all four ingress queues lose a record in one cycle."""
    bench = FaultBench(dut, SEED + 6)
    await bench.start()
    rng = bench.rng
    every_port = (1 << PORTS) - 1
    losses = Counter()

    # Fill the queue
    for _ in range(QUEUE_DEPTH):
        await bench.cycle(pipe_record=random_record(rng))
    await overflow_traffic(bench, 1500, losses)
    for step in range(PORTS + 2):
        assert losses[step, False] + losses[step, True] > 20, f"{step} losses a cycle rarely seen"
    assert losses[PORTS + 1, False] > 100, "few five-loss cycles with a pipeline record"
    assert losses[PORTS + 1, True] > 50, "few five-loss cycles with an ingress record"

    # Same at the top of the count, a few losses below 2^32
    for start in (COUNTER_MASK - 2, COUNTER_MASK - 4, COUNTER_MASK, COUNTER_MASK - 5,
                  COUNTER_MASK - 1, COUNTER_MASK - 3):
        while len(bench.model.queue) < QUEUE_DEPTH:
            await bench.cycle(pipe_record=random_record(rng))
        await FallingEdge(dut.i_clk)
        dut.overflow_r.value = start
        bench.model.overflow = start
        await bench.cycle(pipe_record=random_record(rng), lost=every_port, falling=False)
        assert bench.model.overflow == (start + PORTS + 1) & COUNTER_MASK
        await overflow_traffic(bench, 40, losses)
        assert bench.model.overflow < 1000, f"count from {start:#x} did not wrap"
    await bench.drain()


@cocotb.test()
async def test_interrupt(dut):
    """The interrupt follows a non-empty queue and the enable, one cycle late."""
    bench = FaultBench(dut, SEED + 2)
    await bench.start()
    rng = bench.rng
    for _ in range(2000):
        if rng.random() < 0.05:
            bench.irq_enable ^= 1
        pipe = random_record(rng) if rng.random() < 0.1 else None
        await bench.cycle(pipe_record=pipe, pop=rng.random() < 0.12)
    await bench.drain()


@cocotb.test()
async def test_counters(dut):
    """Random simultaneous pulses on every counter input add up exactly."""
    bench = FaultBench(dut, SEED + 3)
    await bench.start()
    for density in (0.05, 0.5, 1.0, 0.2):
        for _ in range(800):
            await bench.cycle(pulses=bench.random_pulses(density))
    await bench.read_all_counters()
    names = [name for name, _ in COUNTERS]
    assert bench.model.counts[names.index("HDR_TYPE")] > 800 * 5, "never five pulses a cycle"


@cocotb.test()
async def test_counter_wrap(dut):
    """Counters started just below 2^32 wrap to small values."""
    bench = FaultBench(dut, SEED + 4)
    await bench.start()
    start = [COUNTER_MASK - bench.rng.randrange(40) for _ in COUNTERS]
    packed = 0
    for index, value in enumerate(start):
        packed |= value << (32 * index)
    await FallingEdge(dut.i_clk)
    dut.u_counters.count_r.value = packed
    bench.model.counts = list(start)
    bench.snapshots.append(list(start))
    await bench.cycle(falling=False)
    for _ in range(200):
        await bench.cycle(pulses=bench.random_pulses(0.5))
    await bench.read_all_counters()
    assert all(count < 1000 for count in bench.model.counts), "not every counter wrapped"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic empties the queue and clears every count."""
    bench = FaultBench(dut, SEED + 5)
    await bench.start()
    rng = bench.rng
    bench.irq_enable = 1
    for _ in range(400):
        for port in range(PORTS):
            if rng.random() < 0.3:
                bench.waiting[port].append(random_record(rng))
        pipe = random_record(rng) if rng.random() < 0.4 else None
        lost = rng.getrandbits(PORTS) if rng.random() < 0.3 else 0
        await bench.cycle(pipe_record=pipe, pop=rng.random() < 0.2, pulses=bench.random_pulses(0.3),
                          lost=lost)
    assert bench.model.queue, "queue empty before the reset"
    assert bench.model.overflow > 0, "no record lost before the reset"

    # Losses in the last cycle before reset
    await bench.cycle(pipe_record=random_record(rng), lost=(1 << PORTS) - 1)
    await bench.reset(3)

    # First cycle after reset: a record from each source is taken at once, and
    # every ingress loss counts
    for port in range(PORTS):
        bench.waiting[port].append(random_record(rng))
    await bench.cycle(falling=False, lost=(1 << PORTS) - 1)
    assert bench.model.overflow == PORTS
    await bench.cycle(pipe_record=random_record(rng), lost=0b0101)
    for _ in range(10):
        await bench.cycle()
    await bench.read_all_counters()
    await bench.drain()
