# ==============================================================================
# test_xbar.py : inr_xbar unit tests
# ==============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge

from ingress.ingress_model import BEAT_DATA_W, BEAT_META_T, LANES

PORTS = 4
BANKS = 4
BEAT_W = BEAT_META_T.width + BEAT_DATA_W
PACKET_BEATS = 32
TARGET_RATE = 2.72


def value(signal):
    sampled = signal.value
    if hasattr(sampled, "to_unsigned"):
        return sampled.to_unsigned()
    return int(sampled)


def bank_of(slot, beat):
    return (slot + beat) % BANKS


def seed_of(name):
    """Fixed per test unless a seed is given on the command line."""
    base = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    return (base * 7919 + sum(map(ord, name))) & 0xFFFFFFFF


def fill_lanes(port, sequence):
    """Lanes 2 to 31 of a beat, a pattern of its port and sequence number."""
    data = 0
    for lane in range(2, LANES):
        word = (port * 0x9E3779B1) ^ (sequence * 0x85EBCA77) ^ (lane * 0xC2B2AE3D)
        data |= (word & 0xFFFFFFFF) << (32 * lane)
    return data


def make_beat(port, sequence, slot, beat):
    """Beat whose first two lanes name its source port and sequence number."""
    meta = BEAT_META_T.pack(slot=slot, gen=sequence % 16, beat=beat, op=0, strb=1,
                            endi=31, last=3 if beat == PACKET_BEATS - 1 else 0)
    return (meta << BEAT_DATA_W) | fill_lanes(port, sequence) | (sequence << 32) | port


# ==============================================================================
# Sources, sinks and checks
# ==============================================================================


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0

        self.gap_prob = 0.0
        self.bank_ready_prob = 1.0
        self.pending = [deque() for _ in range(PORTS)]
        self.holding = [None] * PORTS
        self.sequence = [0] * PORTS
        self.sent = {}
        self.received = {}
        self.errors = []
        self.grants = [[] for _ in range(BANKS)]
        self.out_beats = 0
        self.window = None
        self.window_beats = 0
        self.ready_now = 0
        self.traffic = None

    def queue(self, port, slot, beat):
        self.pending[port].append((slot, beat))

    def drive(self):
        if self.traffic:
            self.traffic.refill(self, self.cycle)
        valid = 0
        packed = 0
        for port in range(PORTS):
            if self.holding[port] is None and self.pending[port]:
                if not (self.gap_prob and self.rng.random() < self.gap_prob):
                    slot, beat = self.pending[port].popleft()
                    sequence = self.sequence[port]
                    self.sequence[port] += 1
                    self.holding[port] = (sequence, slot, beat)
            if self.holding[port] is not None:
                sequence, slot, beat = self.holding[port]
                valid |= 1 << port
                packed |= make_beat(port, sequence, slot, beat) << (port * BEAT_W)
        self.dut.i_beat_valid.value = valid
        self.dut.i_beat.value = packed
        ready = 0
        for bank in range(BANKS):
            if self.bank_ready_prob >= 1.0 or self.rng.random() < self.bank_ready_prob:
                ready |= 1 << bank
        self.dut.i_bank_ready.value = ready
        self.ready_now = ready

    def sample(self):
        ready_in = value(self.dut.o_beat_ready)
        for port in range(PORTS):
            if self.holding[port] is not None and (ready_in >> port) & 1:
                sequence, slot, beat = self.holding[port]
                pair = (port, bank_of(slot, beat))
                self.sent.setdefault(pair, []).append(sequence)
                self.holding[port] = None
                if self.traffic:
                    self.traffic.accepted(self, port, beat, self.cycle)

        valid = value(self.dut.o_bank_valid)
        if not valid & self.ready_now:
            return
        packed = value(self.dut.o_bank_beat)
        for bank in range(BANKS):
            if not (valid >> bank) & 1 & (self.ready_now >> bank):
                continue
            word = (packed >> (bank * BEAT_W)) & ((1 << BEAT_W) - 1)
            meta = BEAT_META_T.unpack(word >> BEAT_DATA_W)
            port = word & 0xFFFFFFFF
            sequence = (word >> 32) & 0xFFFFFFFF
            if bank_of(meta["slot"], meta["beat"]) != bank:
                self.errors.append(f"bank {bank} got slot {meta['slot']} beat {meta['beat']}")
            if meta["gen"] != sequence % 16:
                self.errors.append(f"bank {bank} got a beat with its fields mixed")
            lanes = word & ((1 << BEAT_DATA_W) - 1) & ~((1 << 64) - 1)
            if port < PORTS and lanes != fill_lanes(port, sequence):
                self.errors.append(f"bank {bank} got lanes 2 to 31 of port {port} changed")
            self.received.setdefault((port, bank), []).append(sequence)
            self.grants[bank].append(port)
            self.out_beats += 1
            if self.window and self.window[0] <= self.cycle < self.window[1]:
                self.window_beats += 1

    def idle(self):
        return not any(self.pending) and all(h is None for h in self.holding) and (
            sum(map(len, self.sent.values())) == sum(map(len, self.received.values())))

    def check(self):
        assert not self.errors, self.errors[:5]
        for pair, sent in self.sent.items():
            got = self.received.get(pair, [])
            assert got == sent, (
                f"port {pair[0]} bank {pair[1]} sent {len(sent)} beats, "
                f"got {len(got)}, order or content differs")
        extra = set(self.received) - set(self.sent)
        assert not extra, f"beats for pairs never sent {extra}"

    async def start(self):
        # Reset goes low before the first evaluation, because from a random
        # start Verilator can see a rising clock edge at time 0
        self.dut.i_rst_n.set(Immediate(0))
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start())
        self.dut.i_beat_valid.value = 0
        self.dut.i_beat.value = 0
        self.dut.i_bank_ready.value = 0
        self.dut.i_rst_n.value = 0
        for _ in range(5):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            if value(self.dut.i_rst_n):
                self.sample()

    async def drain(self, limit=100000):
        for _ in range(limit):
            if self.idle():
                break
            await RisingEdge(self.dut.i_clk)
        for _ in range(20):
            await RisingEdge(self.dut.i_clk)
        self.check()


# ==============================================================================
# Traffic of the throughput test
# ==============================================================================


class PacketTraffic:
    """Back-to-back 32-beat operations of random slots with a one-cycle header gap.

    In lockstep every port starts operation m on the same slot in the same
    cycle, once every port has finished operation m - 1. Otherwise each port
    runs on its own slots from a random start offset.
    """

    def __init__(self, rng, lockstep):
        self.rng = rng
        self.lockstep = lockstep
        self.done = [0] * PORTS
        self.started = [0] * PORTS
        self.next_start = [0 if lockstep else rng.randrange(PACKET_BEATS + 1)
                           for _ in range(PORTS)]
        self.slots = []

    def slot_for(self, port, index):
        if not self.lockstep:
            return self.rng.randrange(512)
        while len(self.slots) <= index:
            self.slots.append(self.rng.randrange(512))
        return self.slots[index]

    def refill(self, bench, cycle):
        for port in range(PORTS):
            if bench.pending[port] or bench.holding[port] is not None:
                continue
            if self.started[port] != self.done[port] or cycle < self.next_start[port]:
                continue
            if self.lockstep and min(self.done) < self.started[port]:
                continue
            slot = self.slot_for(port, self.started[port])
            self.started[port] += 1
            for beat in range(PACKET_BEATS):
                bench.queue(port, slot, beat)

    def accepted(self, bench, port, beat, cycle):
        if beat == PACKET_BEATS - 1:
            self.done[port] += 1
            self.next_start[port] = cycle + 2


async def measure(dut, name, lockstep, cycles=3000, warmup=300):
    bench = Bench(dut, seed_of(name))
    bench.traffic = PacketTraffic(random.Random(seed_of(name) + 1), lockstep)
    bench.window = (warmup, warmup + cycles)
    await bench.start()
    while bench.cycle < warmup + cycles:
        await RisingEdge(dut.i_clk)
    rate = bench.window_beats / cycles
    bench.traffic = None
    bench.pending = [deque() for _ in range(PORTS)]
    await bench.drain()
    return rate


# ==============================================================================
# Tests
# ==============================================================================


@cocotb.test()
async def test_order_and_integrity(dut):
    """Random beats with gaps and bank backpressure arrive once, in order, at their bank."""
    bench = Bench(dut, seed_of("order"))
    bench.gap_prob = 0.3
    bench.bank_ready_prob = 0.6
    for port in range(PORTS):
        for _ in range(600):
            bench.queue(port, bench.rng.randrange(512), bench.rng.randrange(32))
    await bench.start()
    await bench.drain()
    assert bench.out_beats == PORTS * 600


@cocotb.test()
async def test_same_bank_bursts(dut):
    """Long runs to one bank from every port, then to every bank from one port."""
    bench = Bench(dut, seed_of("bursts"))
    bench.bank_ready_prob = 0.8
    for port in range(PORTS):
        for index in range(300):
            slot = bench.rng.randrange(128) * 4
            bench.queue(port, slot, (index // 50) * 4 % 32)
    for index in range(400):
        bench.queue(0, 3, index % 32)
    await bench.start()
    await bench.drain()


@cocotb.test()
async def test_round_robin(dut):
    """Every bank serves competing ports in strict rotation."""
    bench = Bench(dut, seed_of("rr"))
    for port in range(PORTS):
        for index in range(400):
            bench.queue(port, 4 * bench.rng.randrange(128) + 1, 3 + 4 * (index % 8))
    await bench.start()
    await bench.drain()
    grants = bench.grants[0]
    assert len(grants) == PORTS * 400
    steady = grants[8:-8]
    for start in range(len(steady) - PORTS + 1):
        window = steady[start:start + PORTS]
        assert len(set(window)) == PORTS, f"grants {window} not rotating"


@cocotb.test()
async def test_round_robin_backpressure(dut):
    """Under random bank backpressure a waiting port sees at most three other grants."""
    bench = Bench(dut, seed_of("rr2"))
    bench.bank_ready_prob = 0.5
    for port in range(PORTS):
        for index in range(300):
            bench.queue(port, 4 * bench.rng.randrange(128) + 2, 2 + 4 * (index % 8))
    await bench.start()
    await bench.drain()
    grants = bench.grants[0][8:-8]
    for port in range(PORTS):
        positions = [i for i, granted in enumerate(grants) if granted == port]
        gaps = [b - a for a, b in zip(positions, positions[1:])]
        assert max(gaps) <= PORTS, f"port {port} waited {max(gaps) - 1} grants"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic empties the crossbar, and traffic resumes cleanly."""
    bench = Bench(dut, seed_of("reset"))
    bench.bank_ready_prob = 0.3
    for port in range(PORTS):
        for _ in range(200):
            bench.queue(port, bench.rng.randrange(512), bench.rng.randrange(32))
    await bench.start()
    for _ in range(150):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await RisingEdge(dut.i_clk)
    bench.pending = [deque() for _ in range(PORTS)]
    bench.holding = [None] * PORTS
    bench.sent.clear()
    bench.received.clear()
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await ReadOnly()
    assert value(dut.o_bank_valid) == 0, "beats survived reset"
    await RisingEdge(dut.i_clk)
    for port in range(PORTS):
        for _ in range(200):
            bench.queue(port, bench.rng.randrange(512), bench.rng.randrange(32))
    await bench.drain()


@cocotb.test()
async def test_throughput_lockstep(dut):
    """Sustained beats per cycle with the four children of each slot in lockstep."""
    rate = await measure(dut, "lockstep", lockstep=True)
    dut._log.info(f"lockstep: {rate:.3f} beats per cycle")
    assert rate >= TARGET_RATE, rate


@cocotb.test()
async def test_throughput_random_offsets(dut):
    """Sustained beats per cycle with independent slots and random start offsets."""
    rate = await measure(dut, "offsets", lockstep=False)
    dut._log.info(f"random offsets: {rate:.3f} beats per cycle")
    assert rate >= TARGET_RATE, rate
