# ==============================================================================
# test_bank.py : accumulator bank and ALU against the bank model
# ==============================================================================

import math
import random
import struct
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

import bench
from env.memory import AccumulatorRam, check_bit, data_bit, meta_bit
from bank_model import (
    BEAT_META, DT_BF16, DT_E4M3, DT_E5M2, DT_FP16, DT_FP32, DT_INT32, FINAL_EVT, FINAL_BIT,
    FLAG_INEXACT, FLAG_INVALID, FLAG_OVERFLOW, FLAG_SATURATED, LANES, META_CHECK_LSB,
    META_LSB, NARROW_TYPES, OP_MAX, OP_MIN, OP_SUM, PAIR_BITS, PAIR_DATA_BITS, RDREQ, RDRSP,
    SLOT_EVT, SLOT_EVT_POISON, SLOT_FREE, BankModel, bank_beats, narrow_flags,
    narrow_lane_flags, pack, pack_lanes, signed32, truncated_lanes, unpack, unpack_lanes,
)

BANK_ID = bench.PARAMETERS["BANK_ID"]
NUM_SLOTS = bench.PARAMETERS["NUM_SLOTS"]

CLOCK_NS = 2
RSP_LATENCY = 5

# A lone merge writes its word 13 cycles after its handshake, and its
# final-beat event leaves in the cycle after the write
WRITE_LATENCY = 13
EVENT_LATENCY = WRITE_LATENCY + 1

# Longer than the queue can take to empty once the sources stop
DRAIN_CYCLES = 200

# A read-back under traffic may see any op taken this many cycles before it,
# or later. After a drain it sees every op taken before the drain.
READ_WINDOW = 400

# Every test ends well inside this; a hung pipeline fails instead of stalling
TIMEOUT_US = 200

OPS = [(OP_SUM, 0), (OP_MIN, 0), (OP_MAX, 0), (OP_SUM, 1), (OP_MIN, 1), (OP_MAX, 1)]

NEGATIVE_ZERO = 0x8000_0000


def value(handle):
    raw = handle.value
    return raw.to_unsigned() if hasattr(raw, "to_unsigned") else int(raw)


def f32_bits(number):
    return struct.unpack("<I", struct.pack("<f", number))[0]


def f32_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


# ==============================================================================
# Lane data
# ==============================================================================


def exact_lanes(rng):
    """Small integers as FP32, so that every sum of up to 64 of them is exact."""
    return [f32_bits(float(rng.randint(-1024, 1024))) for _ in range(LANES)]


def random_fp_lanes(rng):
    lanes = []
    for _ in range(LANES):
        mantissa = rng.uniform(1.0, 2.0)
        lanes.append(f32_bits(rng.choice([-1.0, 1.0]) * mantissa * 2.0 ** rng.randint(-30, 30)))
    return lanes


def int_lanes(rng):
    return [rng.getrandbits(32) for _ in range(LANES)]


def lanes_for(rng, op, is_int, exact=True):
    if is_int:
        return int_lanes(rng)
    if op == OP_SUM and exact:
        return exact_lanes(rng)
    return random_fp_lanes(rng)


def make_beat(slot, gen, beat, op=OP_SUM, is_int=0, data=None, child_count=1, store=0,
              poison=0, gap=0, strb=1, dtype=None, endi=LANES - 1):
    if dtype is None:
        dtype = DT_INT32 if is_int else DT_FP32
    return {
        "slot": slot, "gen": gen, "beat": beat, "op": op, "is_int": is_int, "dtype": dtype,
        "store": store, "child_count": child_count, "poison": poison, "strb": strb, "stai": 0,
        "endi": endi, "last": 0, "data": list(data if data is not None else [0] * LANES),
        "gap": gap,
    }


# ==============================================================================
# Environment
# ==============================================================================


class BankEnv:
    def __init__(self, dut):
        self.dut = dut
        self.ram = AccumulatorRam.of_bank(dut.u_bank)
        self.model = BankModel(BANK_ID, NUM_SLOTS)
        self.cycle = 0
        self.beats = deque()
        self.current_beat = None
        self.rds = deque()
        self.current_rd = None
        self.free_request = None
        self.free_schedule = {}
        self.rd_open = deque()
        self.accept_cycles = []
        self.held = deque()
        self.rd_cycles = []
        self.poison_seen = []
        self.counts = {"corrected": 0, "uncorrectable": 0, "stale": 0}
        self.failures = []
        self.event_checks = 0
        self.rsp_checks = 0
        self.poison_flag_checks = 0
        self.poison_data_checks = 0
        self.ready_low_cycles = 0
        self.rd_offered_cycles = 0
        self.rd_taken_with_entry = 0
        self.in_reset = False
        self.final_data = {}
        self.final_cycles = {}
        self.on_accept = None
        self.reset_left = 0
        self.released = None
        self.settled = 0

    # ------------------------------------------------------------------ control

    async def start(self):
        # Reset goes low before the first evaluation, because from a random
        # start Verilator can see a rising clock edge at time 0
        self.dut.i_rst_n.set(Immediate(0))
        Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start()
        self.dut.i_rst_n.value = 0
        self.idle_inputs()
        for _ in range(4):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())

    def idle_inputs(self):
        self.dut.i_beat_valid.value = 0
        self.dut.i_beat.value = 0
        self.dut.i_rd_valid.value = 0
        self.dut.i_rd.value = 0
        self.dut.i_free_valid.value = 0
        self.dut.i_free.value = 0

    def send(self, beat):
        self.beats.append(beat)

    def read(self, slot, beat, tag=0, gap=0):
        self.rds.append({"slot": slot, "beat": beat, "tag": tag, "gap": gap})

    async def free(self, slot, gen):
        self.free_request = (slot, gen)
        while self.free_request is not None:
            await FallingEdge(self.dut.i_clk)

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    async def wait_accept(self):
        """Wait for the port to take the next beat; returns its cycle."""
        count = len(self.accept_cycles)
        while len(self.accept_cycles) == count:
            await FallingEdge(self.dut.i_clk)
        return self.accept_cycles[count]

    async def drain(self, extra=DRAIN_CYCLES):
        while self.beats or self.current_beat or self.rds or self.current_rd:
            await FallingEdge(self.dut.i_clk)
        idle_from = self.cycle
        await self.wait_cycles(extra)
        self.settled = idle_from

    def fail(self, message):
        if len(self.failures) < 20:
            self.dut._log.error(message)
        self.failures.append(message)

    # ---------------------------------------------------------------- per cycle

    async def run(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def reset(self, cycles):
        """Hold reset for a number of cycles from the next one, sources running."""
        self.reset_left = cycles

    def drive(self):
        dut = self.dut
        if self.reset_left:
            if not self.in_reset:
                self.in_reset = True
                self.model.reset(self.cycle)
                self.beats.clear()
                self.rds.clear()
                self.current_beat = None
                self.current_rd = None
                self.rd_open.clear()
                self.held.clear()
                self.free_request = None
            dut.i_rst_n.value = 0
            self.reset_left -= 1
        elif self.in_reset:
            dut.i_rst_n.value = 1
            self.in_reset = False
            self.released = self.cycle
            self.counts = {"corrected": 0, "uncorrectable": 0, "stale": 0}
            self.poison_seen = []
            self.model.stale = 0

        if self.current_beat is None and self.beats:
            if self.beats[0]["gap"] > 0:
                self.beats[0]["gap"] -= 1
            else:
                self.current_beat = self.beats.popleft()
                self.current_beat["offered"] = self.cycle
        if self.current_beat is not None:
            beat = self.current_beat
            dut.i_beat.value = (pack(BEAT_META, beat) << 1024) | pack_lanes(beat["data"])
            dut.i_beat_valid.value = 1
        else:
            dut.i_beat_valid.value = 0

        if self.current_rd is None and self.rds:
            if self.rds[0]["gap"] > 0:
                self.rds[0]["gap"] -= 1
            else:
                self.current_rd = self.rds.popleft()
        if self.current_rd is not None:
            dut.i_rd.value = pack(RDREQ, self.current_rd)
            dut.i_rd_valid.value = 1
        else:
            dut.i_rd_valid.value = 0

        if self.free_request is None and self.cycle in self.free_schedule:
            self.free_request = self.free_schedule.pop(self.cycle)
        if self.free_request is not None:
            slot, gen = self.free_request
            dut.i_free.value = pack(SLOT_FREE, {"slot": slot, "gen": gen})
            dut.i_free_valid.value = 1
            self.model.free(slot, gen, self.cycle)
            self.free_request = None
        else:
            dut.i_free_valid.value = 0

    def sample(self):
        dut = self.dut
        beat_ready = value(dut.o_beat_ready)
        rd_ready = value(dut.o_rd_ready)
        beat_valid = self.current_beat is not None
        rd_valid = self.current_rd is not None

        if beat_valid and not beat_ready:
            self.ready_low_cycles += 1
        if rd_valid:
            self.rd_offered_cycles += 1
        if rd_valid and rd_ready and value(dut.u_bank.intake_ready):
            self.rd_taken_with_entry += 1

        if beat_valid and beat_ready:
            beat = self.current_beat
            self.current_beat = None
            self.model.accept(beat, self.cycle)
            self.accept_cycles.append(self.cycle)
            self.held.append(beat)
            if self.on_accept:
                self.on_accept(beat, self.cycle)

        # Beats enter the pipeline in port order, at once or from the port
        # register after a read-back
        if value(dut.u_bank.beat_take):
            if self.held:
                self.held.popleft()["entered"] = self.cycle
            else:
                self.fail(f"cycle {self.cycle}: a beat entered that the port never took")

        if rd_valid and rd_ready:
            request = self.current_rd
            self.current_rd = None
            added, flags_known = self.model.read_back(request["slot"], request["beat"], False,
                                                      self.cycle)
            self.rd_open.append((self.cycle, request, added, flags_known))
            self.rd_cycles.append(self.cycle)

        if self.in_reset:
            return

        if value(dut.o_final_valid):
            self.check_final(unpack(FINAL_EVT, value(dut.o_final)))
        if value(dut.o_rsp_valid):
            self.check_rsp(unpack(RDRSP, value(dut.o_rsp)))
        if value(dut.o_poison_valid):
            evt = unpack(SLOT_EVT, value(dut.o_poison))
            if evt["kind"] != SLOT_EVT_POISON:
                self.fail(f"poison report of kind {evt['kind']}")
            self.poison_seen.append((evt["slot"], evt["gen"]))
        count = value(dut.o_count)
        self.counts["corrected"] += (count >> 2) & 1
        self.counts["uncorrectable"] += (count >> 1) & 1
        self.counts["stale"] += count & 1

    # ----------------------------------------------------------------- checking

    def check_final(self, evt):
        key = (evt["slot"], evt["beat"])
        queue = self.model.expected.get(key, [])
        data = unpack_lanes(evt["data"])
        for expected in queue:
            if expected.seen or expected.dropped:
                continue
            match = expected.gen == evt["gen"] and expected.poison == evt["poison"]
            if match and expected.flags_known:
                match = expected.flags == evt["flags"]
            if match and expected.data_known:
                match = expected.data == data
            if match:
                expected.seen = True
                self.event_checks += 1
                self.poison_flag_checks += int(bool(expected.poison) and expected.flags_known)
                self.poison_data_checks += int(bool(expected.poison) and expected.data_known)
                self.final_data[key] = data
                self.final_cycles.setdefault(key, []).append(self.cycle)
                return
            if expected.optional:
                expected.dropped = True
                continue
            lane = first_difference(data, expected.data)
            self.fail(
                f"cycle {self.cycle}: final event {key} gen {evt['gen']} poison {evt['poison']} "
                f"flags {evt['flags']:#x} lane {lane} {data[lane]:#010x}; expected gen "
                f"{expected.gen} poison {expected.poison} flags {expected.flags:#x} lane {lane} "
                f"{expected.data[lane]:#010x}"
            )
            expected.seen = True
            return
        self.fail(f"cycle {self.cycle}: unexpected final event {key} gen {evt['gen']}")

    def check_rsp(self, rsp):
        if not self.rd_open:
            self.fail(f"cycle {self.cycle}: response without a request")
            return
        taken, request, added, flags_known = self.rd_open.popleft()
        if self.cycle - taken != RSP_LATENCY:
            self.fail(f"response after {self.cycle - taken} cycles")
        if rsp["tag"] != request["tag"] or rsp["beat"] != request["beat"]:
            self.fail(f"response tag/beat {rsp['tag']}/{rsp['beat']} for {request}")
        data = unpack_lanes(rsp["data"])
        start = max(taken - READ_WINDOW, self.settled)
        states = self.model.admissible(request["slot"], request["beat"], start, taken)
        for state in states:
            if state is None:
                if rsp["final"] == 0 and rsp["poison"] == added and rsp["flags"] == 0 and \
                        not any(data):
                    break
                continue
            poison = state.poison | added
            if rsp["final"] != state.final or rsp["poison"] != poison:
                continue
            if flags_known and state.flags_known and rsp["flags"] != state.flags:
                continue
            data_known = state.data_known and not added
            if not data_known or (rsp["stored"] == state.stored and data == state.data):
                self.poison_flag_checks += int(poison and flags_known and state.flags_known)
                self.poison_data_checks += int(poison and data_known)
                break
        else:
            self.fail(
                f"cycle {self.cycle}: read-back {request} final {rsp['final']} poison "
                f"{rsp['poison']} flags {rsp['flags']:#x} lane0 {data[0]:#010x} matches none of "
                f"{len(states)} admissible states"
            )
        self.rsp_checks += 1

    def finish(self, stale_from_optional=False):
        """Every owed event was seen and every counter matches the model."""
        missing_optional = 0
        for key, queue in self.model.expected.items():
            for expected in queue:
                if expected.seen:
                    continue
                if expected.optional:
                    missing_optional += 1
                else:
                    self.fail(f"final event for {key} gen {expected.gen} never came")
        stale = self.model.stale + (missing_optional if stale_from_optional else 0)
        if self.counts["stale"] != stale:
            self.fail(f"stale count {self.counts['stale']}, expected {stale}")
        if self.counts["corrected"] != self.model.corrected:
            self.fail(f"corrected count {self.counts['corrected']}, "
                      f"expected {self.model.corrected}")
        if self.counts["uncorrectable"] != self.model.uncorrectable:
            self.fail(f"uncorrectable count {self.counts['uncorrectable']}, "
                      f"expected {self.model.uncorrectable}")
        if sorted(self.poison_seen) != sorted(self.model.poison_events):
            self.fail(f"poison reports {self.poison_seen}, "
                      f"expected {self.model.poison_events}")
        if self.rd_open:
            self.fail(f"{len(self.rd_open)} read-backs never answered")
        if self.held:
            self.fail(f"{len(self.held)} beats taken at the port never entered the pipeline")
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"
        return missing_optional

    # ---------------------------------------------------------- memory access

    def ram_word(self, slot, beat):
        return self.ram.read(slot, beat)

    def flip(self, slot, beat, *bits):
        self.ram.flip(slot, beat, *bits)


def words_of(slot):
    return bank_beats(BANK_ID, slot)


def first_difference(got, want):
    return next((lane for lane in range(LANES) if got[lane] != want[lane]), 0)


def check_sum_bound(key, lane, inputs, result):
    """An FP32 sum within (n-1)*2^-24*sum|x| of the float64 sum of its inputs."""
    values = [f32_value(bits) for bits in inputs]
    bound = (len(values) - 1) * 2.0 ** -24 * sum(abs(v) for v in values)
    error = abs(f32_value(result) - sum(values))
    assert error <= bound, f"{key} lane {lane}: error {error} over bound {bound}"


def send_sums(env, rng, slot, beats, merges, children):
    for beat in beats:
        for _ in range(merges):
            env.send(make_beat(slot, 0, beat, OP_SUM, 0, exact_lanes(rng), children))


def inject_errors(env, slot, cases):
    for beat, (kind, bits) in cases.items():
        env.flip(slot, beat, *bits)
        env.model.inject(slot, beat, kind)


async def read_back_all(env, slot, beats):
    for beat in beats:
        env.read(slot, beat)
    await env.drain()


# ==============================================================================
# Tests
# ==============================================================================


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_merge_ops(dut):
    """Sum, min and max over FP32 and INT32, back to back and with gaps."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))

    for index, (op, is_int) in enumerate(OPS):
        slot = 10 + index
        children = rng.randint(2, 6)
        for beat in words_of(slot)[:3]:
            for _ in range(children):
                env.send(make_beat(slot, 0, beat, op, is_int, lanes_for(rng, op, is_int),
                                   children, gap=rng.choice([0, 0, 0, 1, 3])))
    await env.drain()
    for index in range(len(OPS)):
        for beat in words_of(10 + index)[:4]:
            env.read(10 + index, beat, tag=index)
    await env.drain()
    env.finish()
    dut._log.info(f"{env.event_checks} final events and {env.rsp_checks} read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_store_result(dut):
    """RESULT stores overwrite final and fresh words and raise the same event."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slot = 40
    beats = words_of(slot)

    for beat in beats[:4]:
        for _ in range(3):
            env.send(make_beat(slot, 0, beat, OP_SUM, 0, exact_lanes(rng), 3))
    # Stores right behind the merges, into the merge chain
    for beat in beats[:2]:
        env.send(make_beat(slot, 0, beat, OP_SUM, 0, random_fp_lanes(rng), 3, store=1))
    # A store into a word never written, and a poisoned store
    env.send(make_beat(slot, 0, beats[5], OP_SUM, 0, random_fp_lanes(rng), 3, store=1))
    env.send(make_beat(slot, 0, beats[6], OP_SUM, 0,
                       truncated_lanes(random_fp_lanes(rng), rng.randrange(LANES)), 3, store=1,
                       poison=1))
    await env.drain()
    for beat in beats:
        env.read(slot, beat, tag=3)
    await env.drain()
    env.finish()


async def hazard_round(env, rng, slots, exact, read_rate, max_gap):
    """Every word of the round gets its children in a random interleaving."""
    pending = []
    for slot in slots:
        for beat in rng.sample(words_of(slot), 2):
            op, is_int = rng.choice(OPS)
            children = rng.randint(2, 12)
            store = rng.random() < 0.3
            contributions = [(slot, beat, op, is_int, children, 0)] * children
            pending.append(contributions + ([(slot, beat, op, is_int, children, 1)]
                                            if store else []))
    while any(pending):
        word = rng.choice([queue for queue in pending if queue])
        slot, beat, op, is_int, children, store = word.pop(0)
        gap = 0 if rng.random() < 0.7 else rng.randint(1, max_gap)
        env.send(make_beat(slot, env.model.gen[slot], beat, op, is_int,
                           lanes_for(rng, op, is_int, exact), children, store=store, gap=gap))
        if rng.random() < read_rate:
            env.read(slot, rng.choice(words_of(slot)), tag=rng.getrandbits(3),
                     gap=rng.randint(0, 4))
    await env.drain()
    for slot in slots:
        await env.free(slot, (env.model.gen[slot] + 1) & 0xF)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_hazard_stress(dut):
    """Many beats to few words, random gaps and random read-backs."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    # Gaps up to twelve cycles reach every age at which a beat can find the
    # previous op of its word
    for round_index in range(30):
        slots = rng.sample(range(NUM_SLOTS), 3)
        await hazard_round(env, rng, slots, exact=round_index % 2 == 0, read_rate=0.15,
                           max_gap=[1, 3, 12][round_index % 3])
    env.finish()
    dut._log.info(
        f"{len(env.accept_cycles)} beats, {env.event_checks} final events, "
        f"{env.rsp_checks} read-backs checked"
    )


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_lockstep_rate(dut):
    """Four beats for a word on consecutive cycles, then the next word, at full rate."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slots = list(range(100, 116))
    for slot in slots:
        for beat in words_of(slot):
            for _ in range(4):
                env.send(make_beat(slot, 0, beat, OP_SUM, 0, exact_lanes(rng), 4))
    await env.drain()

    first, last = env.accept_cycles[0], env.accept_cycles[-1]
    beats = len(env.accept_cycles)
    rate = beats / (last - first + 1)
    dut._log.info(f"lockstep: {beats} beats in {last - first + 1} cycles, "
                  f"{rate:.3f} beats per cycle")
    env.finish()
    assert rate >= 1.0, f"lockstep rate {rate:.3f} beats per cycle"
    assert env.ready_low_cycles == 0, f"port not ready in {env.ready_low_cycles} cycles"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_free_under_traffic(dut):
    """Frees land among a slot's beats; old-generation beats are dropped and counted."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slots = [200, 201, 202, 203]
    believed = {slot: 0 for slot in slots}
    used = set()

    # A new generation's beat right behind an old one on the same word must not
    # take the old op's result
    for slot in slots:
        beat = words_of(slot)[0]
        env.send(make_beat(slot, believed[slot], beat, OP_SUM, 0, random_fp_lanes(rng), 1))
        await env.wait_accept()
        believed[slot] = (believed[slot] + 1) & 0xF
        await env.free(slot, believed[slot])
        env.send(make_beat(slot, believed[slot], beat, OP_SUM, 0, random_fp_lanes(rng), 1))
        used.add((slot, believed[slot], beat))
    await env.drain()

    for _ in range(40):
        for _ in range(rng.randint(4, 16)):
            slot = rng.choice(slots)
            gen = believed[slot]
            if rng.random() < 0.15:
                gen = (gen - 1) & 0xF
            # One beat per word and generation, so that every beat either
            # raises its event or is counted stale
            free_words = [beat for beat in words_of(slot) if (slot, gen, beat) not in used]
            if not free_words:
                continue
            beat = rng.choice(free_words)
            used.add((slot, gen, beat))
            env.send(make_beat(slot, gen, beat, OP_SUM, 0, random_fp_lanes(rng), 1,
                               gap=rng.choice([0, 0, 1, 2])))
        backlog = rng.randint(0, 3)
        while len(env.beats) > backlog:
            await env.wait_cycles(1)
        await env.wait_cycles(rng.randint(0, 12))
        slot = rng.choice(slots)
        believed[slot] = (believed[slot] + 1) & 0xF
        used = {key for key in used if key[0] != slot or key[1] != believed[slot]}
        await env.free(slot, believed[slot])
    await env.drain()
    cut_short = env.finish(stale_from_optional=True)
    dut._log.info(f"{len(env.accept_cycles)} beats: {env.event_checks} final events, "
                  f"{env.counts['stale']} counted stale, {cut_short} of them freed in flight")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_free_near_write(dut):
    """A free up to one cycle before a beat's write drops it, one at the write does not."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    taken = []
    env.on_accept = lambda item, cycle: taken.append(cycle)

    # The free takes effect one cycle after i_free
    for index, offset in enumerate(range(-3, 2)):
        slot = 130 + index
        beat = words_of(slot)[index % 8]
        stale_before = env.counts["stale"]
        taken.clear()
        env.send(make_beat(slot, 0, beat, OP_SUM, 1, int_lanes(rng), 1))
        await env.wait_accept()
        write = taken[0] + WRITE_LATENCY
        env.free_schedule[write + offset] = (slot, 1)
        await env.drain()

        stale = env.counts["stale"] - stale_before
        events = env.final_cycles.get((slot, beat), [])
        if offset < 0:
            assert not events and stale == 1, \
                f"free at write {offset:+d}: events {events}, {stale} stale"
        else:
            assert events == [write + 1] and stale == 0, \
                f"free at write {offset:+d}: events {events}, {stale} stale, expected {[write + 1]}"
        env.read(slot, beat)
        await env.drain()
    env.on_accept = None
    env.finish(stale_from_optional=True)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sticky_state(dut):
    """Flags and poison stay set through later merges, forwarded or read back."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slot = 70
    beats = words_of(slot)
    big = f32_bits(3.0e38)
    one = f32_bits(1.0)
    infinity = 0x7F80_0000
    signalling = 0x7F80_0001

    def lanes(first, rest=0):
        return [first] + [rest] * (LANES - 1)

    sequences = [
        # Overflow, then an exact add to infinity
        (OP_SUM, [lanes(big), lanes(big), lanes(one)]),
        # Invalid from inf - inf, then a quiet NaN that raises nothing
        (OP_SUM, [lanes(infinity), lanes(infinity | 0x8000_0000), lanes(one)]),
        # Invalid from a signalling NaN in a minimum
        (OP_MIN, [lanes(signalling, one), lanes(one), lanes(one)]),
    ]
    for gap in (0, 20):
        for index, (op, contributions) in enumerate(sequences):
            beat = beats[index + (3 if gap else 0)]
            for data in contributions:
                env.send(make_beat(slot, 0, beat, op, 0, data, len(contributions), gap=gap))

    # A poisoned contribution poisons the word; an empty transfer changes nothing
    for index in range(3):
        data = int_lanes(rng)
        if index == 1:
            data = truncated_lanes(data, rng.randrange(1, LANES))
        env.send(make_beat(slot, 0, beats[6], OP_SUM, 1, data, 3, poison=index == 1))
    env.send(make_beat(slot, 0, beats[7], OP_SUM, 1, int_lanes(rng), 2))
    env.send(make_beat(slot, 0, beats[7], OP_SUM, 1, int_lanes(rng), 2, strb=0))
    env.send(make_beat(slot, 0, beats[7], OP_SUM, 1, int_lanes(rng), 2, gap=12))

    # Poisoned floating-point words keep their merge and narrowing flags. The
    # poisoned beat holds a truncated packet's lanes, which are +0 once missing.
    # The other contributions hold -0 there, so that the word reads +0 in those
    # lanes only if the padding was merged as +0.
    padded = 71
    padded_beats = words_of(padded)
    poisoned = [
        # FP16 overflow, poison in the middle
        (OP_SUM, DT_FP16, [(lanes(one, NEGATIVE_ZERO), 0), (lanes(f32_bits(70000.0)), 1),
                           (lanes(one, NEGATIVE_ZERO), 0)]),
        # BF16 inexact, the poisoned beat makes the word final
        (OP_SUM, DT_BF16, [(lanes(one, NEGATIVE_ZERO), 0), (lanes(f32_bits(2.0 ** -10)), 1)]),
        # E4M3 saturation, poison first
        (OP_MAX, DT_E4M3, [(lanes(f32_bits(500.0)), 1), (lanes(one, NEGATIVE_ZERO), 0),
                           (lanes(one, NEGATIVE_ZERO), 0)]),
        # FP32 overflow in the merge itself
        (OP_SUM, DT_FP32, [(lanes(big, NEGATIVE_ZERO), 0), (lanes(big), 1)]),
    ]
    for gap in (0, 20):
        for index, (op, dtype, contributions) in enumerate(poisoned):
            beat = padded_beats[index + (4 if gap else 0)]
            for data, poison in contributions:
                env.send(make_beat(padded, 0, beat, op, 0, data, len(contributions),
                                   poison=poison, gap=gap, dtype=dtype))

    await env.drain()
    await read_back_all(env, slot, beats)
    await read_back_all(env, padded, padded_beats)
    env.finish()
    for index in range(3):
        assert env.final_data.get((slot, beats[index])) is not None

    # Each padded word must be poisoned, flagged and matched, +0 where padded
    for beat in padded_beats:
        events = env.model.expected[(padded, beat)]
        assert [(event.poison, event.seen) for event in events] == [(1, True)]
        assert events[0].flags, f"model gives poisoned word {beat} no flags"
        assert events[0].data[1:] == [0] * (LANES - 1), \
            f"model gives padded lanes of word {beat} other than +0"
    assert env.poison_flag_checks >= 2 * len(padded_beats) + 2, \
        f"only {env.poison_flag_checks} poisoned events and read-backs compared with flags"
    assert env.poison_data_checks >= 2 * len(padded_beats) + 2, \
        f"only {env.poison_data_checks} poisoned events and read-backs compared with data"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_merge_latency(dut):
    """Cycles from the port to the final event, alone and behind an earlier merge."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    taken = []
    env.on_accept = lambda item, cycle: taken.append(cycle)

    # A merge with nothing ahead of it on its word
    slot = 80
    beat = words_of(slot)[0]
    env.send(make_beat(slot, 0, beat, OP_SUM, 1, int_lanes(rng), 1))
    await env.drain()
    latency = env.final_cycles[(slot, beat)][0] - taken[0]
    assert latency == EVENT_LATENCY, f"lone merge: event {latency} cycles after the port"

    # A second merge k cycles behind the first: forwarded when it can issue one
    # ALU pass after the first, otherwise issued once the first has written
    for spacing in range(1, 14):
        slot = 81 + spacing
        beat = words_of(slot)[spacing % 8]
        taken.clear()
        env.send(make_beat(slot, 0, beat, OP_SUM, 1, int_lanes(rng), 2))
        env.send(make_beat(slot, 0, beat, OP_SUM, 1, int_lanes(rng), 2, gap=spacing - 1))
        await env.drain()
        assert taken[1] - taken[0] == spacing
        if spacing <= 5:
            expected = EVENT_LATENCY + 5
        else:
            expected = max(EVENT_LATENCY + 11, spacing + EVENT_LATENCY)
        latency = env.final_cycles[(slot, beat)][0] - taken[0]
        assert latency == expected, \
            f"merges {spacing} apart: event {latency} cycles after the first, expected {expected}"
    env.on_accept = None
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ecc_merge(dut):
    """Errors found by a merge: correction, counting, poison and the poison report."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slot = 300
    beats = words_of(slot)
    children = 4

    send_sums(env, rng, slot, beats, 2, children)
    await env.drain()

    pair = rng.randrange(16)
    cases = {
        beats[0]: ("single", [pair * PAIR_BITS + rng.randrange(PAIR_DATA_BITS)]),
        beats[1]: ("single", [pair * PAIR_BITS + PAIR_DATA_BITS + rng.randrange(8)]),
        beats[2]: ("single", [0 * PAIR_BITS + 3, 9 * PAIR_BITS + 40]),
        beats[3]: ("meta_single", [META_LSB + rng.randrange(13)]),
        beats[4]: ("double", [pair * PAIR_BITS + 5, pair * PAIR_BITS + 61]),
        beats[5]: ("meta_double", [META_LSB + 1, META_CHECK_LSB + 2]),
        beats[6]: ("double", [7 * PAIR_BITS + 70, 7 * PAIR_BITS + 12]),
    }
    inject_errors(env, slot, cases)

    # The first merge finds the error; the next two complete the word
    send_sums(env, rng, slot, beats, children - 2, children)
    await env.drain()

    # Merges rewrote the words, so reading them finds nothing more
    await read_back_all(env, slot, beats)
    env.finish()
    assert env.counts["corrected"] == 4 and env.counts["uncorrectable"] == 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ecc_read_back(dut):
    """Errors found by a read-back: corrected answer, repair, count and poison."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slot = 310
    beats = words_of(slot)

    send_sums(env, rng, slot, beats, 3, 3)
    await env.drain()
    clean = {beat: env.ram_word(slot, beat) for beat in beats}

    # Single flips are answered corrected and the stored word is repaired
    single_bits = {
        beats[0]: [4 * PAIR_BITS + 17],
        beats[1]: [15 * PAIR_BITS + PAIR_DATA_BITS + 7],
        beats[2]: [FINAL_BIT],
        beats[3]: [2 * PAIR_BITS + 1, 11 * PAIR_BITS + 50],
    }
    for beat, bits in single_bits.items():
        env.flip(slot, beat, *bits)
        env.model.inject(slot, beat, "meta_single" if bits == [FINAL_BIT] else "single")
        env.read(slot, beat, tag=5)
    await env.drain()
    for beat in single_bits:
        if env.ram_word(slot, beat) != clean[beat]:
            env.fail(f"word {beat} not repaired after its read-back")

    # Double flips poison the answer and the word, once
    env.flip(slot, beats[4], 6 * PAIR_BITS + 2, 6 * PAIR_BITS + 3)
    env.model.inject(slot, beats[4], "double")
    env.flip(slot, beats[5], META_LSB + 4, META_LSB + 9)
    env.model.inject(slot, beats[5], "meta_double")
    for beat in (beats[4], beats[5], beats[4], beats[5]):
        env.read(slot, beat, tag=6, gap=2)
    await env.drain()

    # A read-back behind a merge in flight answers but leaves the count and the
    # repair to the merge
    beat = beats[6]
    env.flip(slot, beat, 3 * PAIR_BITS + 30)
    env.model.inject(slot, beat, "single")
    taken = []
    env.on_accept = lambda item, cycle: taken.append(cycle)
    env.send(make_beat(slot, 0, beat, OP_SUM, 0, exact_lanes(rng), 3))
    while not taken:
        await env.wait_cycles(1)
    await env.wait_cycles(3)
    env.read(slot, beat, tag=7)
    await env.drain()
    env.on_accept = None
    if env.rd_cycles[-1] - taken[0] < 4:
        env.fail("the read-back did not follow the merge closely enough")

    # Every word still holds what the model says
    for beat in beats:
        env.read(slot, beat, tag=4)
    await env.drain()
    env.finish()
    assert env.counts["corrected"] == 5 and env.counts["uncorrectable"] == 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ecc_merge_count(dut):
    """Errors in the merge count: a corrected count still finishes the word on time."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slot = 320
    beats = words_of(slot)
    children = 5

    # The injection helpers follow the bench's word layout
    assert meta_bit("count") == META_LSB and meta_bit("final") == FINAL_BIT
    assert meta_bit("check") == META_CHECK_LSB
    assert data_bit(2 * 9 + 1, 0) == 9 * PAIR_BITS + 32
    assert check_bit(3, 0) == 3 * PAIR_BITS + PAIR_DATA_BITS

    send_sums(env, rng, slot, beats, 2, children)
    await env.drain()

    count_bits = rng.sample(range(7), 4)
    cases = {
        beats[0]: ("meta_single", [meta_bit("count", count_bits[0])]),
        beats[1]: ("meta_single", [meta_bit("count", count_bits[1])]),
        beats[2]: ("meta_single", [meta_bit("count", 1)]),
        beats[3]: ("meta_single", [meta_bit("check", rng.randrange(6))]),
        beats[4]: ("meta_double", [meta_bit("count", count_bits[2]),
                                   meta_bit("count", count_bits[3])]),
        beats[5]: ("meta_double", [meta_bit("count", 0), meta_bit("check", 5)]),
        beats[6]: ("single", [data_bit(rng.randrange(LANES), rng.randrange(32))]),
        beats[7]: ("single", [check_bit(rng.randrange(16), rng.randrange(8))]),
    }
    inject_errors(env, slot, cases)

    send_sums(env, rng, slot, beats, children - 2, children)
    await env.drain()

    await read_back_all(env, slot, beats)
    env.finish()
    assert env.counts["corrected"] == 6 and env.counts["uncorrectable"] == 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_back_priority(dut):
    """A read-back takes the slot of a beat, and answers after a fixed latency."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slots = [400, 401]
    for _ in range(300):
        slot = rng.choice(slots)
        env.send(make_beat(slot, 0, rng.choice(words_of(slot)), OP_MAX, 1, int_lanes(rng), 64))
        if rng.random() < 0.5:
            slot = rng.choice(slots)
            env.read(slot, rng.choice(words_of(slot)), tag=rng.getrandbits(3))
    await env.drain()
    env.finish()
    assert env.rd_taken_with_entry == 0, \
        "the pipeline entry was ready in a cycle that took a read-back"
    dut._log.info(f"{env.rsp_checks} read-backs against {len(env.accept_cycles)} beats")


# A ready collision-queue entry, or a beat with room at the pipeline entry,
# gives way for at most four cycles in a row, and ready entries are taken
# round robin. The merge bound counts from the pipeline entry.
YIELD_LIMIT = 4
QUEUE_ENTRIES = 16
LONE_MERGE_BOUND = EVENT_LATENCY + QUEUE_ENTRIES * (YIELD_LIMIT + 1)

# Cycles allowed per beat in the chained round before the test gives up
CHAIN_CYCLES_PER_BEAT = 20


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_merges_behind_read_backs(dut):
    """A read-back offered in every cycle holds no merge back past the bound."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    lone_slots = list(range(410, 418))
    chain_slots = list(range(420, 428))
    streaming = [True]
    env.on_accept = lambda item, cycle: item.__setitem__("accepted", cycle)

    async def hold_read_backs():
        while streaming[0]:
            while len(env.rds) < 4:
                slot = rng.choice(lone_slots + chain_slots)
                env.read(slot, rng.choice(words_of(slot)), tag=rng.getrandbits(3))
            await FallingEdge(dut.i_clk)

    async def wait_events(keys, limit):
        while env.cycle < limit and not all(key in env.final_cycles for key in keys):
            await env.wait_cycles(1)

    cocotb.start_soon(hold_read_backs())
    while not env.rd_cycles:
        await env.wait_cycles(1)
    start = env.cycle
    offered_before = env.rd_offered_cycles
    taken_before = len(env.rd_cycles)

    # One merge per word, so every merge raises its own final event
    lone = []
    for slot in lone_slots:
        for beat in words_of(slot):
            item = make_beat(slot, 0, beat, OP_SUM, 1, int_lanes(rng), 1)
            lone.append(item)
    rng.shuffle(lone)
    for item in lone:
        env.send(item)
    keys = [(item["slot"], item["beat"]) for item in lone]
    await wait_events(keys, env.cycle + len(lone) * (YIELD_LIMIT + 1) + LONE_MERGE_BOUND)
    lone_end = env.cycle

    window = lone_end - start
    offered = env.rd_offered_cycles - offered_before
    taken = len(env.rd_cycles) - taken_before
    assert offered == window, f"read-back offered in {offered} of {window} cycles"
    assert taken * (YIELD_LIMIT + 1) >= window * YIELD_LIMIT - YIELD_LIMIT, \
        f"read-backs taken in {taken} of {window} cycles"
    latencies = []
    held_cycles = []
    for item in lone:
        key = (item["slot"], item["beat"])
        assert "accepted" in item, f"beat {key} never taken while read-backs were offered"
        port_wait = item["accepted"] - item["offered"]
        assert port_wait <= YIELD_LIMIT, f"beat {key} refused for {port_wait} cycles"
        held = item["entered"] - item["accepted"]
        assert held <= YIELD_LIMIT, f"beat {key} held at the port for {held} cycles"
        held_cycles.append(held)
        assert key in env.final_cycles, f"merge {key} not done {window} cycles into the stream"
        latency = env.final_cycles[key][0] - item["entered"]
        assert latency <= LONE_MERGE_BOUND, \
            f"merge {key} took {latency} cycles, bound {LONE_MERGE_BOUND}"
        latencies.append(latency)
    assert max(latencies) > EVENT_LATENCY, "no merge waited in the collision queue"
    assert max(held_cycles) > 0, "no beat waited in the port register"

    # Several children per word, interleaved, so that merges also wait in
    # the queue behind earlier merges of their word
    pending = []
    for slot in chain_slots:
        for beat in rng.sample(words_of(slot), 3):
            op, is_int = rng.choice(OPS)
            children = rng.randint(2, 6)
            pending.append([make_beat(slot, 0, beat, op, is_int, lanes_for(rng, op, is_int),
                                      children) for _ in range(children)])
    chain_keys = [(queue[0]["slot"], queue[0]["beat"]) for queue in pending]
    count = sum(len(queue) for queue in pending)
    while any(pending):
        env.send(rng.choice([queue for queue in pending if queue]).pop(0))
    chain_start = env.cycle
    await wait_events(chain_keys, chain_start + count * CHAIN_CYCLES_PER_BEAT)
    chain_window = env.cycle - chain_start
    done = sum(key in env.final_cycles for key in chain_keys)
    assert done == len(chain_keys), \
        f"{done} of {len(chain_keys)} chained words done {chain_window} cycles into the stream"
    assert env.rd_offered_cycles - offered_before == env.cycle - start, \
        "read-back not offered in every cycle of the chained round"

    streaming[0] = False
    await env.drain()
    for slot in lone_slots + chain_slots:
        for beat in words_of(slot):
            env.read(slot, beat, tag=1)
    await env.drain()
    env.on_accept = None
    env.finish()
    dut._log.info(
        f"lone merges: {len(lone)} in {window} cycles, latency {min(latencies)} to "
        f"{max(latencies)} (bound {LONE_MERGE_BOUND}), held at the port up to "
        f"{max(held_cycles)} cycles, read-backs taken in {taken} cycles; "
        f"chained: {count} merges into {len(chain_keys)} words in {chain_window} cycles; "
        f"{env.rsp_checks} read-backs checked"
    )


async def reset_under_traffic(env, rng, slot):
    for _ in range(120):
        env.send(make_beat(slot, 0, rng.choice(words_of(slot)), OP_SUM, 1, int_lanes(rng), 64))
        if rng.random() < 0.2:
            env.read(slot, rng.choice(words_of(slot)), tag=1)
    await env.free(slot + 1, 5)
    await env.wait_cycles(rng.randint(20, 60))
    env.reset(3)
    while not env.in_reset:
        await env.wait_cycles(1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset under traffic clears the bank, and the first cycle after it takes a beat."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slot = 450
    taken = []
    env.on_accept = lambda item, cycle: taken.append(cycle)

    # The slot freed before reset is back at generation 0
    await reset_under_traffic(env, rng, slot)
    taken.clear()
    env.send(make_beat(slot, 0, words_of(slot)[0], OP_SUM, 1, int_lanes(rng), 1))
    env.send(make_beat(slot + 1, 0, words_of(slot + 1)[0], OP_MIN, 0, random_fp_lanes(rng), 1))
    await env.drain()
    assert taken and taken[0] == env.released, \
        f"first beat taken in cycle {taken[:1]}, reset ended at cycle {env.released}"

    # Words written before reset read back as never written
    await reset_under_traffic(env, rng, slot)
    env.read(slot, words_of(slot)[1], tag=2)
    env.send(make_beat(slot, 0, words_of(slot)[1], OP_SUM, 1, int_lanes(rng), 1))
    await env.drain()
    assert env.rd_cycles[-1] == env.released, "read-back refused in the first cycle after reset"
    env.read(slot, words_of(slot)[1], tag=3)
    await env.drain()
    env.on_accept = None
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_fp_sum_bound(dut):
    """Random FP32 sums against the float64 sum, within (n-1)*2^-24*sum|x|."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    contributions = {}
    slots = [500, 501]
    for slot in slots:
        for beat in words_of(slot):
            children = rng.randint(2, 16)
            contributions[(slot, beat)] = []
            for _ in range(children):
                data = random_fp_lanes(rng)
                contributions[(slot, beat)].append(data)
                env.send(make_beat(slot, 0, beat, OP_SUM, 0, data, children,
                                   gap=rng.choice([0, 0, 2])))
    await env.drain()
    for slot in slots:
        for beat in words_of(slot):
            env.read(slot, beat)
    await env.drain()
    env.finish()

    # The events matched the model in arrival order. Any order must also meet
    # the bound against the float64 sum.
    for key, inputs in contributions.items():
        result = env.final_data[key]
        for lane in range(LANES):
            check_sum_bound(key, lane, [data[lane] for data in inputs], result[lane])


# ==============================================================================
# Truncated contributions
# ==============================================================================

def order_free_lane(op, is_int, values):
    """Result of one lane where the merge order cannot matter."""
    if is_int:
        if op == OP_SUM:
            return sum(values) & 0xFFFF_FFFF
        pick = min if op == OP_MIN else max
        return pick(values, key=signed32)
    if op == OP_SUM:
        total = sum(f32_value(bits) for bits in values)
        if total == 0:
            # Only -0 plus -0 gives -0 when rounding to nearest
            return NEGATIVE_ZERO if all(bits == NEGATIVE_ZERO for bits in values) else 0
        return f32_bits(total)
    # -0 ranks below +0
    pick = min if op == OP_MIN else max
    return pick(values, key=lambda bits: (f32_value(bits), not bits >> 31))


def truncated_word_lanes(rng, mode):
    if mode == "int":
        return int_lanes(rng)
    if mode == "exact":
        return exact_lanes(rng)
    if mode == "zeros":
        # -0 shows whether the padding was merged as +0
        return [rng.choice([NEGATIVE_ZERO, bits]) for bits in exact_lanes(rng)]
    return random_fp_lanes(rng)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_truncated_words(dut):
    """Words merged with truncated contributions hold the received lanes and +0 in the rest."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    coverage = Counter()
    words = 0
    kinds = [(OP_SUM, 1, "int"), (OP_MIN, 1, "int"), (OP_MAX, 1, "int"),
             (OP_SUM, 0, "exact"), (OP_SUM, 0, "zeros"), (OP_SUM, 0, "random"),
             (OP_MIN, 0, "exact"), (OP_MIN, 0, "random"), (OP_MAX, 0, "exact"),
             (OP_MAX, 0, "random")]

    for _ in range(8):
        slots = rng.sample(range(NUM_SLOTS), 3)
        pending = []
        inputs = {}
        for slot in slots:
            gen = env.model.gen[slot]
            for beat in rng.sample(words_of(slot), 4):
                op, is_int, mode = kinds[words % len(kinds)]
                dtype = DT_INT32 if is_int else rng.choice([DT_FP32] + list(NARROW_TYPES))
                endi = LANES - 1 if rng.random() < 0.6 else rng.randrange(LANES)
                children = rng.randint(1, 6)
                cut = set(rng.sample(range(children), 2 if children > 1 and rng.random() < 0.2
                                     else 1))

                env.final_data.pop((slot, beat), None)
                beats, values = [], []
                for child in range(children):
                    data = truncated_word_lanes(rng, mode)
                    if child in cut:
                        received = 0 if rng.random() < 0.2 else rng.randrange(1, LANES)
                        data = truncated_lanes(data, received)
                        coverage["whole beat padded" if received == 0 else "beat cut"] += 1
                        place = "only" if children == 1 else "first" if child == 0 else \
                            "last" if child == children - 1 else "middle"
                        coverage[f"{place} child"] += 1
                    beats.append(make_beat(slot, gen, beat, op, is_int, data, children,
                                           poison=int(child in cut), dtype=dtype, endi=endi))
                    values.append(data)

                # A truncated RESULT stored over the finished word
                if rng.random() < 0.15:
                    data = truncated_lanes(truncated_word_lanes(rng, mode),
                                           rng.randrange(LANES))
                    beats.append(make_beat(slot, gen, beat, op, is_int, data, children, store=1,
                                           poison=1, dtype=dtype, endi=endi))
                    coverage["store"] += 1
                else:
                    inputs[(slot, beat)] = (op, is_int, mode, values)
                coverage[f"{['sum', 'min', 'max'][op]} {'int' if is_int else mode}"] += 1
                pending.append(beats)
                words += 1

        while any(pending):
            item = rng.choice([queue for queue in pending if queue]).pop(0)
            item["gap"] = 0 if rng.random() < 0.7 else rng.randint(1, 12)
            env.send(item)
        await env.drain()
        for slot in slots:
            for beat in words_of(slot):
                env.read(slot, beat, tag=rng.getrandbits(3))
        await env.drain()

        # Besides the model's arrival order, any order must give the same
        # bits, or, for other FP sums, meet the bound against the float64 sum
        for key, (op, is_int, mode, values) in inputs.items():
            result = env.final_data.get(key)
            assert result is not None, f"no final event matched for word {key}"
            for lane in range(LANES):
                lane_values = [data[lane] for data in values]
                if mode == "random" and op == OP_SUM:
                    check_sum_bound(key, lane, lane_values, result[lane])
                else:
                    want = order_free_lane(op, is_int, lane_values)
                    assert result[lane] == want, \
                        f"{key} lane {lane}: {result[lane]:#010x}, expected {want:#010x}"
            coverage["order-free checks"] += 1
        for slot in slots:
            await env.free(slot, (env.model.gen[slot] + 1) & 0xF)
    env.finish()

    dut._log.info("truncation coverage: %s", dict(sorted(coverage.items())))
    for name in ["whole beat padded", "beat cut", "store", "only child", "first child",
                 "middle child", "last child"]:
        assert coverage[name] >= 2, f"{name} reached {coverage[name]} times"
    assert env.poison_data_checks >= 2 * words, \
        f"only {env.poison_data_checks} poisoned events and read-backs compared with data"
    dut._log.info(f"{words} words, {env.event_checks} final events and {env.rsp_checks} "
                  f"read-backs checked, {env.poison_data_checks} of them poisoned")


# ==============================================================================
# Narrowing flags
# ==============================================================================

INFINITY = 0x7F80_0000
NEGATIVE_INFINITY = 0xFF80_0000
QUIET_NAN = 0x7FC0_0000

ALL_TYPES = NARROW_TYPES + (DT_FP32, DT_INT32)

# Values that every type holds exactly, so they raise nothing
BENIGN = [f32_bits(number) for number in (0.0, 1.0, -1.0, 0.5, -2.0, 3.0, -0.25)]

FP32_LARGEST = float.fromhex("0x1.fffffep127")

# Fraction bits, smallest normal exponent and largest finite value
NARROW_RANGE = {
    DT_BF16: (7, -126, float.fromhex("0x1.fep127")),
    DT_FP16: (10, -14, 65504.0),
    DT_E4M3: (3, -6, 448.0),
    DT_E5M2: (2, -14, 57344.0),
}

ALL_FLAGS = (FLAG_SATURATED, FLAG_INEXACT, FLAG_OVERFLOW, FLAG_INVALID)
FLAG_NAMES = {FLAG_SATURATED: "saturated", FLAG_INEXACT: "inexact",
              FLAG_OVERFLOW: "overflow", FLAG_INVALID: "invalid"}


def narrow_cases():
    """FP32 values with the flags that the narrowing table gives them."""
    value = f32_bits
    inexact = FLAG_INEXACT
    overflow = FLAG_OVERFLOW | FLAG_INEXACT
    saturated = FLAG_SATURATED | FLAG_INEXACT
    return {
        DT_BF16: [
            (value(1.5), 0), (value(1 + 2 ** -8), inexact), (0x7F7F_7FFF, inexact),
            (0x7F7F_8000, overflow), (0xFF7F_FFFF, overflow), (value(2 ** -133), 0),
            (value(2 ** -135), inexact), (0x0000_0001, inexact), (INFINITY, 0),
            (NEGATIVE_INFINITY, 0), (QUIET_NAN, FLAG_INVALID),
        ],
        DT_FP16: [
            (value(65504.0), 0), (value(65519.0), inexact), (value(65520.0), overflow),
            (value(-1.0e5), overflow), (value(1 + 2 ** -11), inexact), (value(2 ** -24), 0),
            (value(2 ** -25), inexact), (INFINITY, 0), (NEGATIVE_INFINITY, 0),
            (QUIET_NAN, FLAG_INVALID),
        ],
        DT_E4M3: [
            (value(448.0), 0), (value(-464.0), inexact), (value(465.0), saturated),
            (value(-1000.0), saturated), (0x7F7F_FFFF, saturated), (value(1.0625), inexact),
            (value(2 ** -9), 0), (value(2 ** -11), inexact), (INFINITY, FLAG_SATURATED),
            (NEGATIVE_INFINITY, FLAG_SATURATED), (QUIET_NAN, FLAG_INVALID),
        ],
        DT_E5M2: [
            (value(57344.0), 0), (value(61439.0), inexact), (value(-61440.0), saturated),
            (value(1.0e6), saturated), (value(1.125), inexact), (value(2 ** -16), 0),
            (value(2 ** -18), inexact), (INFINITY, 0), (NEGATIVE_INFINITY, 0),
            (QUIET_NAN, FLAG_INVALID),
        ],
        DT_FP32: [
            (QUIET_NAN, 0), (0x7F7F_FFFF, 0), (INFINITY, 0), (value(1 + 2 ** -23), 0),
            (0x0000_0001, 0),
        ],
        DT_INT32: [(QUIET_NAN, 0), (0x7F7F_FFFF, 0), (INFINITY, 0), (0xFFFF_FFFF, 0)],
    }


def raising_values(dtype):
    """Values that raise a flag in the type, or in any narrow type for FP32 and INT32."""
    types = [dtype] if dtype in NARROW_TYPES else NARROW_TYPES
    return [bits for kind in types for bits, flags in narrow_cases()[kind] if flags]


def check_table(cases):
    """The reference must give every directed value its flags from the table."""
    for dtype, values in cases.items():
        for bits, flags in values:
            got = narrow_lane_flags(dtype, bits)
            assert got == flags, f"reference: type {dtype} {bits:#010x} gives {got:#x}, not {flags:#x}"


def seen_narrowed(env, keys):
    """Model events of the given words that were matched with narrowing flags."""
    found = 0
    for key in keys:
        for expected in env.model.expected.get(key, []):
            if expected.seen and not expected.poison and expected.narrowed:
                found += 1
    return found


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_narrow_flags_directed(dut):
    """Each narrowing flag of each type, alone and ORed, in final events and read-backs."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    cases = narrow_cases()
    check_table(cases)

    # One word per value, the value in a random lane inside endi and a
    # raising value in every lane past it
    words = []
    for dtype, values in cases.items():
        raising = raising_values(dtype)
        for bits, flags in values + [(None, None)]:
            lanes = [rng.choice(BENIGN) for _ in range(LANES)]
            if bits is None:
                # Every raising value of the type in one word
                chosen = [value for value, _ in values]
                endi = LANES - 1
                for lane, value in zip(rng.sample(range(LANES), len(chosen)), chosen):
                    lanes[lane] = value
                flags = 0
                for _, case_flags in values:
                    flags |= case_flags
            else:
                lane = rng.randrange(LANES)
                endi = rng.randint(lane, LANES - 1)
                lanes[lane] = bits
                for past in range(endi + 1, LANES):
                    lanes[past] = rng.choice(raising)
            words.append((dtype, lanes, endi, flags))

    slots = iter(range(160, NUM_SLOTS))
    slot, free_words = None, []
    keys = []
    for index, (dtype, lanes, endi, flags) in enumerate(words):
        if not free_words:
            slot = next(slots)
            free_words = list(words_of(slot))
        beat = free_words.pop(0)
        # A sum from the identity, or a minimum or maximum of a value with
        # itself, leaves every lane as sent
        op = [OP_SUM, OP_MIN, OP_MAX][index % 3]
        is_int = int(dtype == DT_INT32)
        children = 1 if op == OP_SUM else 2
        for _ in range(children):
            env.send(make_beat(slot, 0, beat, op, is_int, lanes, children, dtype=dtype,
                               endi=endi, gap=rng.choice([0, 0, 2])))
        keys.append(((slot, beat), flags))
    await env.drain()

    for (slot, beat), _ in keys:
        env.read(slot, beat, tag=slot & 7)
    await env.drain()
    model_flags = {key: [event.narrowed for event in env.model.expected[key]] for key, _ in keys}

    # A store over a flagged word writes flags 0
    stored = [key for key, flags in keys if flags][::3]
    for slot, beat in stored:
        env.send(make_beat(slot, 0, beat, OP_SUM, 0, raising_values(DT_E4M3)[:1] * LANES, 1,
                           store=1, dtype=DT_E4M3))
    await env.drain()
    for slot, beat in stored:
        env.read(slot, beat, tag=1)
    await env.drain()
    env.finish()

    # The model must have given every word the flags of its table entry
    for key, flags in keys:
        assert model_flags[key] == [flags], \
            f"model gives word {key} narrowing flags {model_flags[key]}, table {flags:#x}"
    raised = sum(1 for _, flags in keys if flags)
    assert seen_narrowed(env, [key for key, _ in keys]) == raised
    dut._log.info(f"{len(keys)} words, {raised} with narrowing flags, "
                  f"{env.event_checks} events and {env.rsp_checks} read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_narrow_flags_past_endi(dut):
    """Lanes past endi raise nothing, the lane at endi does, and the final beat's endi counts."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))

    # Each word is its type, operator, contributions as (lanes, endi) and
    # whether its final value must raise narrowing flags
    words = []
    for dtype in NARROW_TYPES:
        raising = raising_values(dtype)
        for endi in [0, 1, 15, 30] + rng.sample(range(2, 30), 3):
            lanes = [rng.choice(BENIGN) for _ in range(endi + 1)]
            lanes += [rng.choice(raising) for _ in range(endi + 1, LANES)]
            words.append((dtype, OP_SUM, [(lanes, endi)], False))
            at_endi = list(lanes)
            at_endi[endi] = rng.choice(raising)
            words.append((dtype, OP_SUM, [(at_endi, endi)], True))

        # The final merge's endi applies, not that of earlier merges
        endi = rng.randint(0, 29)
        lanes = [rng.choice(BENIGN) for _ in range(endi + 1)]
        lanes += [rng.choice(raising) for _ in range(endi + 1, LANES)]
        for op in (OP_MIN, OP_MAX):
            words.append((dtype, op, [(lanes, LANES - 1), (lanes, endi)], False))
            words.append((dtype, op, [(lanes, endi), (lanes, LANES - 1)], True))

    slots = iter(range(180, NUM_SLOTS))
    slot, free_words = None, []
    keys = []
    for dtype, op, contributions, raises in words:
        lanes, _ = contributions[-1]
        assert narrow_flags(dtype, lanes) != 0, "the word has no raising lane past endi"
        if not free_words:
            slot = next(slots)
            free_words = list(words_of(slot))
        beat = free_words.pop(0)
        for lanes, endi in contributions:
            env.send(make_beat(slot, 0, beat, op, 0, lanes, len(contributions), dtype=dtype,
                               endi=endi, gap=rng.choice([0, 0, 1, 5])))
        keys.append(((slot, beat), raises))
    await env.drain()

    for (slot, beat), _ in keys:
        env.read(slot, beat, tag=2)
    await env.drain()
    env.finish()

    for key, raises in keys:
        events = env.model.expected[key]
        assert len(events) == 1 and bool(events[0].narrowed) == raises, \
            f"model gives word {key} narrowing flags {events[0].narrowed:#x}"
    assert seen_narrowed(env, [key for key, _ in keys]) == sum(raises for _, raises in keys)
    dut._log.info(f"{len(keys)} words, {env.event_checks} events and {env.rsp_checks} "
                  f"read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_narrow_flags_final_only(dut):
    """Partial results that would raise narrowing flags leave none when the final value does not."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    cases = narrow_cases()

    # Sum X, -X, then a benign value. Minimum of a large positive X, -1 and
    # 0.5, and maximum of a large negative X, 1 and -0.5. Every merge is exact.
    words = []
    for dtype in NARROW_TYPES:
        finite = [bits for bits, flags in cases[dtype] if flags and bits & 0x7F80_0000 != INFINITY]
        unbounded = [bits for bits, flags in cases[dtype] if flags and bits & 0x7FC0_0000 != QUIET_NAN]
        partial = [rng.choice(finite) for _ in range(LANES)]
        words.append((dtype, OP_SUM, [partial, [bits ^ 0x8000_0000 for bits in partial],
                                      [rng.choice(BENIGN) for _ in range(LANES)]]))
        partial = [rng.choice(unbounded) & 0x7FFF_FFFF for _ in range(LANES)]
        words.append((dtype, OP_MIN, [partial, [f32_bits(-1.0)] * LANES,
                                      [f32_bits(0.5)] * LANES]))
        partial = [rng.choice(unbounded) | 0x8000_0000 for _ in range(LANES)]
        words.append((dtype, OP_MAX, [partial, [f32_bits(1.0)] * LANES,
                                      [f32_bits(-0.5)] * LANES]))

    slots = iter(range(230, NUM_SLOTS))
    slot, free_words = None, []
    keys = []
    for dtype, op, contributions in words:
        assert narrow_flags(dtype, contributions[0]) != 0
        if not free_words:
            slot = next(slots)
            free_words = list(words_of(slot))
        keys.append((slot, free_words.pop(0), dtype, op, contributions))

    # One merge, so every word holds a partial that would raise flags
    for slot, beat, dtype, op, contributions in keys:
        env.send(make_beat(slot, 0, beat, op, 0, contributions[0], 3, dtype=dtype,
                           gap=rng.choice([0, 0, 3])))
    await env.drain()
    partial = {}
    for slot, beat, _, _, _ in keys:
        state = env.model.words[(slot, beat)]
        partial[(slot, beat)] = (state.count, state.flags, state.final)
        env.read(slot, beat, tag=3)
    await env.drain()

    # The last two merges, back to back with a read-back of each word
    for slot, beat, dtype, op, contributions in keys:
        for lanes in contributions[1:]:
            env.send(make_beat(slot, 0, beat, op, 0, lanes, 3, dtype=dtype))
        env.read(slot, beat, tag=4, gap=rng.randint(0, 12))
    await env.drain()
    for slot, beat, _, _, _ in keys:
        env.read(slot, beat, tag=5)
    await env.drain()
    env.finish()
    for slot, beat, _, _, _ in keys:
        assert partial[(slot, beat)] == (1, 0, 0)
        assert [event.flags for event in env.model.expected[(slot, beat)]] == [0]
    assert env.event_checks == len(keys)
    dut._log.info(f"{len(keys)} words, {env.rsp_checks} read-backs checked")


def narrow_value(rng, dtype, exact):
    """A lane value over the type's range and a little past both ends."""
    fraction_bits, min_exponent, largest = NARROW_RANGE[dtype]
    roll = rng.random()
    if roll < 0.01:
        return rng.choice([INFINITY, NEGATIVE_INFINITY, QUIET_NAN])
    if roll < 0.05 and not exact:
        return rng.choice(raising_values(dtype))
    top = int(math.floor(math.log2(largest)))
    if roll < 0.09 and not exact:
        # Within about an ulp of the largest finite value, either side
        magnitude = largest + rng.uniform(-1.0, 1.5) * 2.0 ** (top - fraction_bits)
        return f32_bits(rng.choice([-1.0, 1.0]) * min(magnitude, FP32_LARGEST))
    exponent = min(rng.randint(min_exponent - fraction_bits - 2, top + 1), 127)
    kept = fraction_bits if exact or rng.random() < 0.4 else 23
    fraction = rng.getrandbits(kept)
    if exact:
        # Inside the normal range, so the value is held exactly
        exponent = min(max(exponent, min_exponent), top)
        if exponent == top:
            fraction = min(fraction, int((largest / 2.0 ** top - 1) * 2 ** kept))
    magnitude = (1 + fraction / 2 ** kept) * 2.0 ** exponent
    return f32_bits(rng.choice([-1.0, 1.0]) * magnitude)


def random_narrow_lanes(rng, dtype, op, mode):
    if dtype == DT_INT32:
        return int_lanes(rng)
    if dtype == DT_FP32:
        if mode == "exact":
            return lanes_for(rng, op, 0)
        kind = rng.choice(NARROW_TYPES)
        return [narrow_value(rng, kind, False) for _ in range(LANES)]
    if mode == "exact":
        return [narrow_value(rng, dtype, True) for _ in range(LANES)]
    if mode == "one":
        lanes = [narrow_value(rng, dtype, True) for _ in range(LANES)]
        lanes[rng.randrange(LANES)] = narrow_value(rng, dtype, False)
        return lanes
    return [narrow_value(rng, dtype, False) for _ in range(LANES)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_narrow_flags_random(dut):
    """Random types, operators, child counts, endi and values, interleaved, with read-backs."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    word_types = {}

    for _ in range(32):
        pending = []
        slots = rng.sample(range(NUM_SLOTS), 3)
        for slot in slots:
            gen = env.model.gen[slot]
            for beat in rng.sample(words_of(slot), 3):
                dtype = rng.choice(ALL_TYPES)
                op = rng.choice([OP_SUM, OP_MIN, OP_MAX])
                is_int = int(dtype == DT_INT32)
                children = rng.randint(1, 6)
                endi = LANES - 1 if rng.random() < 0.4 else rng.randrange(LANES)
                mode = rng.choice(["exact", "one", "one", "random"])
                word_types[(slot, gen, beat)] = (dtype, endi)
                beats = [make_beat(slot, gen, beat, op, is_int,
                                   random_narrow_lanes(rng, dtype, op, mode), children,
                                   dtype=dtype, endi=endi) for _ in range(children)]
                if rng.random() < 0.15:
                    beats.append(make_beat(slot, gen, beat, op, is_int,
                                           random_narrow_lanes(rng, dtype, op, "random"),
                                           children, store=1, dtype=dtype, endi=endi))
                pending.append(beats)
        while any(pending):
            beat = rng.choice([queue for queue in pending if queue]).pop(0)
            beat["gap"] = 0 if rng.random() < 0.7 else rng.randint(1, 12)
            env.send(beat)
            if rng.random() < 0.2:
                slot = rng.choice(slots)
                env.read(slot, rng.choice(words_of(slot)), tag=rng.getrandbits(3),
                         gap=rng.randint(0, 4))
        await env.drain()
        for slot in slots:
            await env.free(slot, (env.model.gen[slot] + 1) & 0xF)
    env.finish()

    # The stimulus must have reached every flag of every type, and the endi mask
    coverage = Counter()
    for (slot, beat), queue in env.model.expected.items():
        for expected in queue:
            if not expected.seen or expected.poison:
                continue
            dtype, endi = word_types[(slot, expected.gen, beat)]
            for flag in ALL_FLAGS:
                if expected.narrowed & flag:
                    coverage[(dtype, FLAG_NAMES[flag])] += 1
            if dtype in NARROW_TYPES:
                if narrow_flags(dtype, expected.data) != expected.narrowed:
                    coverage["masked past endi"] += 1
    dut._log.info("narrowing coverage: %s", dict(sorted(coverage.items(), key=str)))
    for dtype in NARROW_TYPES:
        raised = ["inexact", "invalid"]
        raised += ["saturated"] if dtype in (DT_E4M3, DT_E5M2) else ["overflow"]
        for name in raised:
            assert coverage[(dtype, name)] >= 3, f"type {dtype} {name} reached {coverage[(dtype, name)]} times"
    assert coverage["masked past endi"] >= 10
    dut._log.info(f"{len(env.accept_cycles)} beats, {env.event_checks} final events, "
                  f"{env.rsp_checks} read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_narrow_flags_forwarding(dut):
    """A final merge at every spacing behind its predecessor, forwarded or read again."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    cases = narrow_cases()
    slots = iter(range(260, NUM_SLOTS))
    keys = []

    # The final value raises, or only the partial before it does
    for spacing in range(1, 14):
        for dtype in NARROW_TYPES:
            finite = [bits for bits, flags in cases[dtype] if flags and bits & 0x7F80_0000 != INFINITY]
            slot = next(slots)
            beats = words_of(slot)
            lane = rng.randrange(LANES)
            endi = rng.randint(lane, LANES - 1)

            raising = [0] * LANES
            raising[lane] = rng.choice(raising_values(dtype))
            env.send(make_beat(slot, 0, beats[0], OP_SUM, 0, [0] * LANES, 2, dtype=dtype, endi=endi))
            env.send(make_beat(slot, 0, beats[0], OP_SUM, 0, raising, 2, dtype=dtype, endi=endi,
                               gap=spacing - 1))
            keys.append(((slot, beats[0]), True))

            partial = [0] * LANES
            partial[lane] = rng.choice(finite)
            cancel = [bits ^ 0x8000_0000 if bits else 0 for bits in partial]
            env.send(make_beat(slot, 0, beats[1], OP_SUM, 0, partial, 2, dtype=dtype, endi=endi))
            env.send(make_beat(slot, 0, beats[1], OP_SUM, 0, cancel, 2, dtype=dtype, endi=endi,
                               gap=spacing - 1))
            keys.append(((slot, beats[1]), False))

            # Three merges at the same spacing, the last one raising
            for index in range(3):
                data = raising if index == 2 else [0] * LANES
                env.send(make_beat(slot, 0, beats[2], OP_SUM, 0, data, 3, dtype=dtype, endi=endi,
                                   gap=spacing - 1 if index else 0))
            keys.append(((slot, beats[2]), True))
        await env.drain()
    for slot, beat in [key for key, _ in keys]:
        env.read(slot, beat, tag=6)
    await env.drain()
    env.finish()

    for key, raises in keys:
        events = env.model.expected[key]
        assert len(events) == 1 and bool(events[0].narrowed) == raises, \
            f"model gives word {key} narrowing flags {events[0].narrowed:#x}"
    dut._log.info(f"{len(keys)} words, {env.event_checks} events and {env.rsp_checks} "
                  f"read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_narrow_flags_adjacent(dut):
    """Final merges of different words and types on consecutive cycles each take their own flags."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))

    # Each value raises a flag in its own type and none in the other one, so
    # flags or a format taken from a neighbouring op show up in either word
    value = f32_bits
    pairs = [
        (DT_BF16, value(1 + 2 ** -8), DT_FP16),
        (DT_E4M3, value(465.0), DT_FP16),
        (DT_FP16, value(65520.0), DT_FP32),
        (DT_E5M2, value(1.125), DT_BF16),
        (DT_FP16, QUIET_NAN, DT_INT32),
    ]
    for raising, bits, quiet in pairs:
        assert narrow_lane_flags(raising, bits) and not narrow_lane_flags(quiet, bits), \
            f"reference: {bits:#010x} does not separate types {raising} and {quiet}"

    keys = []
    for slot in range(450, 458):
        for index, beat in enumerate(words_of(slot)):
            raising, bits, quiet = rng.choice(pairs)
            raises = (slot + index) % 2 == 0
            dtype = raising if raises else quiet
            lanes = [0] * LANES
            lanes[rng.randrange(LANES)] = bits
            env.send(make_beat(slot, 0, beat, OP_SUM, int(dtype == DT_INT32), lanes, 1,
                               dtype=dtype))
            keys.append(((slot, beat), raises))
    await env.drain()
    assert env.ready_low_cycles == 0, f"port not ready in {env.ready_low_cycles} cycles"

    for slot, beat in [key for key, _ in keys]:
        env.read(slot, beat, tag=slot & 7)
    await env.drain()
    env.finish()

    for key, raises in keys:
        events = env.model.expected[key]
        assert len(events) == 1 and bool(events[0].narrowed) == raises, \
            f"model gives word {key} narrowing flags {events[0].narrowed:#x}"
    assert seen_narrowed(env, [key for key, _ in keys]) == sum(raises for _, raises in keys)
    dut._log.info(f"{len(keys)} words back to back, {env.event_checks} events and "
                  f"{env.rsp_checks} read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_narrow_flags_ecc(dut):
    """Stored narrowing flags survive a corrected error in the metadata or the data."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    slots = [340, 341, 342, 343]

    for slot in slots:
        for beat in words_of(slot):
            dtype = rng.choice(NARROW_TYPES)
            lanes = [rng.choice(BENIGN) for _ in range(LANES)]
            for lane in rng.sample(range(LANES), rng.randint(1, 3)):
                lanes[lane] = rng.choice(raising_values(dtype))
            env.send(make_beat(slot, 0, beat, OP_SUM, 0, lanes, 1, dtype=dtype))
    await env.drain()
    flagged = [(slot, beat) for slot in slots for beat in words_of(slot)
               if env.model.words[(slot, beat)].flags]

    # One error per word: a flags bit, another metadata bit, a data bit, or
    # two flags bits, which poison the word
    kinds = ["flags", "meta", "data", "flags", "double"]
    for index, (slot, beat) in enumerate(flagged):
        kind = kinds[index % len(kinds)]
        if kind == "flags":
            env.flip(slot, beat, meta_bit("flags", rng.randrange(4)))
            env.model.inject(slot, beat, "meta_single")
        elif kind == "meta":
            env.flip(slot, beat, meta_bit("check", rng.randrange(6)))
            env.model.inject(slot, beat, "meta_single")
        elif kind == "data":
            env.flip(slot, beat, data_bit(rng.randrange(LANES), rng.randrange(32)))
            env.model.inject(slot, beat, "single")
        else:
            first, second = rng.sample(range(4), 2)
            env.flip(slot, beat, meta_bit("flags", first), meta_bit("flags", second))
            env.model.inject(slot, beat, "meta_double")
        env.read(slot, beat, tag=index & 7, gap=rng.randint(0, 3))
    await env.drain()

    # The repaired words read back with their flags
    for slot, beat in flagged:
        env.read(slot, beat, tag=7)
    await env.drain()
    env.finish()
    assert len(flagged) >= 20, f"only {len(flagged)} words with narrowing flags"
    dut._log.info(f"{len(flagged)} flagged words, {env.rsp_checks} read-backs checked")


# ==============================================================================
# Final-beat event after the write
# ==============================================================================

# Cycles from the handshake to the issue stage, and from issue to write
MERGE_ISSUE = 3
READ_ISSUE = 1
ISSUE_TO_WRITE = WRITE_LATENCY - MERGE_ISSUE

# A successor this close behind its predecessor is forwarded from the ALU
FORWARD_SPACING = 5

# Enough for a few ops to write and answer once the sources stop
SHORT_DRAIN = 30


class EventLog:
    """Final-beat events, poison reports, read-back answers and a few bank
    internals, each with its cycle."""

    def __init__(self, env):
        self.env = env
        self.finals = []
        self.poisons = []
        self.responses = []
        self.bypass = []
        self.forward_narrow = []
        self.reset_cycles = []

    async def run(self):
        dut = self.env.dut
        bank = dut.u_bank
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            cycle = self.env.cycle
            if not value(dut.i_rst_n):
                self.reset_cycles.append((cycle, value(dut.o_beat_ready), value(dut.o_rd_ready),
                                          value(dut.o_final_valid)))
                continue
            if value(dut.o_final_valid):
                self.finals.append((cycle, unpack(FINAL_EVT, value(dut.o_final))))
            if value(dut.o_poison_valid):
                evt = unpack(SLOT_EVT, value(dut.o_poison))
                self.poisons.append((cycle, evt["slot"], evt["gen"]))
            if value(dut.o_rsp_valid):
                self.responses.append((cycle, unpack(RDRSP, value(dut.o_rsp))))
            if value(bank.ram_bypass):
                self.bypass.append(cycle)
            if value(bank.forward_narrow_r) and value(bank.i_alu_narrow_flags):
                self.forward_narrow.append(cycle)

    def finals_of(self, slot, beat, gen=None):
        return [(cycle, evt) for cycle, evt in self.finals if evt["slot"] == slot and
                evt["beat"] == beat and (gen is None or evt["gen"] == gen)]

    def response_at(self, cycle):
        return next((rsp for seen, rsp in self.responses if seen == cycle), None)


class ScheduledResetEnv(BankEnv):
    """Bank environment that also asserts reset in given cycles."""

    def __init__(self, dut):
        super().__init__(dut)
        self.reset_schedule = {}

    def drive(self):
        if self.cycle in self.reset_schedule:
            self.reset_left = self.reset_schedule.pop(self.cycle)
        super().drive()


async def start_logged(dut, env_class=BankEnv):
    env = env_class(dut)
    await env.start()
    log = EventLog(env)
    cocotb.start_soon(log.run())
    env.on_accept = lambda item, cycle: item.__setitem__("accepted", cycle)
    return env, log


def word_source(first_slot):
    for slot in range(first_slot, NUM_SLOTS):
        for beat in words_of(slot):
            yield slot, beat


def one_lane(bits, lane):
    lanes = [0] * LANES
    lanes[lane] = bits
    return lanes


def benign_lanes(rng):
    return [rng.choice(BENIGN) for _ in range(LANES)]


def finite_raising(dtype):
    return [bits for bits in raising_values(dtype) if bits & 0x7F80_0000 != INFINITY]


def state_tuple(state):
    return (state.data, state.final, state.poison, state.flags, state.stored)


def response_tuple(rsp):
    return (unpack_lanes(rsp["data"]), rsp["final"], rsp["poison"], rsp["flags"], rsp["stored"])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_final_merge_forwarded_successor(dut):
    """A merge or store behind the final merge of its word takes the word's narrowing flags."""
    env, log = await start_logged(dut)
    rng = random.Random(random.getrandbits(32))
    words = word_source(20)
    cases = []

    # The final merge issues as if alone, so that a successor is forwarded
    # exactly when it is at most five cycles behind. A merge of another word,
    # final in FP32 or INT32 and holding a value that raises in the first
    # word's type, goes between the two.
    for spacing in range(1, 14):
        for dtype in NARROW_TYPES:
            for successor in ("poisoned", "clean", "store"):
                slot, beat = next(words)
                other_slot, other_beat = next(words)
                bits = rng.choice(raising_values(dtype))
                lanes = one_lane(bits, rng.randrange(LANES))
                other_type = rng.choice([DT_FP32, DT_INT32])
                other = make_beat(other_slot, 0, other_beat, OP_SUM, int(other_type == DT_INT32),
                                  lanes, 1, dtype=other_type)

                if successor == "poisoned":
                    data = truncated_lanes(benign_lanes(rng), rng.randrange(LANES))
                    follower = make_beat(slot, 0, beat, OP_SUM, 0, data, 2, poison=1, dtype=dtype)
                else:
                    follower = make_beat(slot, 0, beat, OP_SUM, 0, benign_lanes(rng), 2,
                                         store=int(successor == "store"), dtype=dtype)

                env.send(make_beat(slot, 0, beat, OP_SUM, 0, [0] * LANES, 2, dtype=dtype))
                env.send(make_beat(slot, 0, beat, OP_SUM, 0, lanes, 2, dtype=dtype,
                                   gap=rng.choice([FORWARD_SPACING - 1, 12])))
                if spacing == 1:
                    env.send(follower)
                    env.send(other)
                else:
                    env.send(other)
                    follower["gap"] = spacing - 2
                    env.send(follower)
                cases.append((slot, beat, other_slot, other_beat, spacing, successor))
        await env.drain(extra=SHORT_DRAIN)

    for slot, beat, other_slot, other_beat, _, _ in cases:
        env.read(slot, beat, tag=1)
        env.read(other_slot, other_beat, tag=2)
    await env.drain(extra=SHORT_DRAIN)
    env.finish()

    forwarded = 0
    for slot, beat, other_slot, other_beat, spacing, successor in cases:
        events = env.model.expected[(slot, beat)]
        narrowed = events[0].narrowed
        assert narrowed, f"model gives final word {(slot, beat)} no narrowing flags"
        if successor == "poisoned":
            assert len(events) == 2 and events[1].flags & narrowed == narrowed
        elif successor == "store":
            assert len(events) == 2 and events[1].flags == 0
        else:
            assert len(events) == 1
            assert env.model.words[(slot, beat)].flags & narrowed == narrowed
        assert env.model.expected[(other_slot, other_beat)][0].narrowed == 0
        forwarded += int(spacing <= FORWARD_SPACING)
    assert len(log.forward_narrow) == forwarded, \
        f"flags forwarded in {len(log.forward_narrow)} cycles, expected {forwarded}"
    dut._log.info(f"{len(cases)} words with a successor, {forwarded} forwarded with flags, "
                  f"{env.event_checks} events and {env.rsp_checks} read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_final_words_consecutive(dut):
    """Words of different groups and types become final on consecutive cycles, among partials."""
    env, log = await start_logged(dut)
    rng = random.Random(random.getrandbits(32))
    cases = narrow_cases()

    # Values that raise in one type and not in another
    splits = [(raising, bits, quiet) for raising in NARROW_TYPES
              for bits, flags in cases[raising] if flags
              for quiet in ALL_TYPES if quiet != raising and not narrow_lane_flags(quiet, bits)]
    assert len({(raising, quiet) for raising, _, quiet in splits}) >= 12

    finals = []
    partials = []
    free_slots = iter(range(20, NUM_SLOTS))
    for round_index in range(16):
        slots = [next(free_slots) for _ in range(4)]
        raising, bits, quiet = rng.choice(splits)
        partial_type = rng.choice(NARROW_TYPES)
        benign_type = rng.choice(ALL_TYPES)
        lane = rng.randrange(LANES)
        partial = [rng.choice(finite_raising(partial_type)) for _ in range(LANES)]
        cancel = [value ^ 0x8000_0000 for value in partial]

        first = (slots[0], rng.choice(words_of(slots[0])), raising, one_lane(bits, lane))
        second = (slots[1], rng.choice(words_of(slots[1])), quiet, one_lane(bits, lane))
        third = (slots[3], rng.choice(words_of(slots[3])), benign_type,
                 [rng.choice(BENIGN) for _ in range(LANES)])
        partial_word = (slots[2], rng.choice(words_of(slots[2])))

        # Final, final, partial, final, then the partial's cancelling merge,
        # which is forwarded. Rounds are spaced so that it never takes the
        # issue slot of the next round's beats.
        gap = rng.choice([6, 8, 12])
        for index, (slot, beat, dtype, lanes) in enumerate([first, second, third]):
            item = make_beat(slot, 0, beat, OP_SUM, int(dtype == DT_INT32), lanes, 1, dtype=dtype,
                             gap=gap if index == 0 else 0)
            env.send(item)
            finals.append((item, narrow_lane_flags(dtype, bits) != 0 if index < 2 else False))
            if index == 1:
                env.send(make_beat(partial_word[0], 0, partial_word[1], OP_SUM, 0, partial, 2,
                                   dtype=partial_type))
        env.send(make_beat(partial_word[0], 0, partial_word[1], OP_SUM, 0, cancel, 2,
                           dtype=partial_type))
        partials.append(partial_word)
    await env.drain(extra=SHORT_DRAIN)

    for item, _ in finals:
        env.read(item["slot"], item["beat"], tag=3)
    for slot, beat in partials:
        env.read(slot, beat, tag=4)
    await env.drain(extra=SHORT_DRAIN)
    env.finish()

    assert env.ready_low_cycles == 0, f"port not ready in {env.ready_low_cycles} cycles"
    for item, raises in finals:
        key = (item["slot"], item["beat"])
        events = env.model.expected[key]
        assert len(events) == 1 and bool(events[0].narrowed) == raises, \
            f"model gives word {key} narrowing flags {events[0].narrowed:#x}"
        seen = [cycle for cycle, _ in log.finals_of(*key)]
        assert seen == [item["accepted"] + EVENT_LATENCY], \
            f"word {key} taken in cycle {item['accepted']}, events in cycles {seen}"
    for key in partials:
        events = env.model.expected[key]
        assert len(events) == 1 and events[0].narrowed == 0 and events[0].flags == 0
    dut._log.info(f"{len(finals)} final words, {len(partials)} partial words, "
                  f"{env.event_checks} events and {env.rsp_checks} read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_back_near_final_write(dut):
    """Read-backs and other writes next to a final write leave the event and the answers whole."""
    env, log = await start_logged(dut)
    rng = random.Random(random.getrandbits(32))
    words = word_source(120)

    # Read-back of the word issued one cycle before its final write, in it,
    # and in the two cycles after it
    timed = []
    for offset in (-1, 0, 1, 2):
        for dtype in NARROW_TYPES:
            slot, beat = next(words)
            env.send(make_beat(slot, 0, beat, OP_SUM, 0, [0] * LANES, 2, dtype=dtype))
            await env.drain(extra=SHORT_DRAIN)
            before = env.model.words[(slot, beat)].copy()
            item = make_beat(slot, 0, beat, OP_SUM, 0,
                             one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)), 2,
                             dtype=dtype)
            env.send(item)
            env.read(slot, beat, tag=offset & 7, gap=WRITE_LATENCY - READ_ISSUE + offset)
            await env.drain(extra=SHORT_DRAIN)
            after = env.model.words[(slot, beat)].copy()
            timed.append((slot, beat, offset, item["accepted"], env.rd_cycles[-1], before, after))

    # Another word written in the cycle before or after the final write: a
    # read-back's scrub, a store and a truncated, poisoned final merge
    neighbours = []
    for kind in ("scrub", "store", "poisoned"):
        for side in (-1, 1):
            for dtype in NARROW_TYPES:
                slot, beat = next(words)
                other_slot, other_beat = next(words)
                for word_slot, word_beat in ((slot, beat), (other_slot, other_beat)):
                    env.send(make_beat(word_slot, 0, word_beat, OP_SUM, 0, [0] * LANES, 2,
                                       dtype=dtype))
                await env.drain(extra=SHORT_DRAIN)
                lanes = one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES))
                final = make_beat(slot, 0, beat, OP_SUM, 0, lanes, 2, dtype=dtype)
                if kind == "scrub":
                    env.flip(other_slot, other_beat,
                             data_bit(rng.randrange(LANES), rng.randrange(32)))
                    env.model.inject(other_slot, other_beat, "single")
                    env.send(final)
                    env.read(other_slot, other_beat, tag=5,
                             gap=WRITE_LATENCY + side - READ_ISSUE - ISSUE_TO_WRITE)
                else:
                    data = benign_lanes(rng)
                    if kind == "poisoned":
                        data = truncated_lanes(data, rng.randrange(LANES))
                    other = make_beat(other_slot, 0, other_beat, OP_SUM, 0, data, 2,
                                      store=int(kind == "store"), poison=int(kind == "poisoned"),
                                      dtype=dtype)
                    for item in ([other, final] if side < 0 else [final, other]):
                        env.send(item)
                await env.drain(extra=SHORT_DRAIN)
                neighbours.append((kind, side, final, (other_slot, other_beat)))

    # A final merge issued in the cycle that a read-back scrubs its word
    scrubbed = []
    for dtype in NARROW_TYPES:
        slot, beat = next(words)
        env.send(make_beat(slot, 0, beat, OP_SUM, 0, [0] * LANES, 2, dtype=dtype))
        await env.drain(extra=SHORT_DRAIN)
        env.flip(slot, beat, data_bit(rng.randrange(LANES), rng.randrange(32)))
        env.model.inject(slot, beat, "single")
        env.read(slot, beat, tag=6)
        final = make_beat(slot, 0, beat, OP_SUM, 0,
                          one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)), 2,
                          dtype=dtype, gap=READ_ISSUE + ISSUE_TO_WRITE - MERGE_ISSUE)
        env.send(final)
        await env.drain(extra=SHORT_DRAIN)
        scrubbed.append((final, env.rd_cycles[-1]))

    for slot, beat, _, _, _, _, _ in timed:
        env.read(slot, beat, tag=7)
    for _, _, final, other in neighbours:
        env.read(final["slot"], final["beat"], tag=7)
        env.read(*other, tag=7)
    await env.drain(extra=SHORT_DRAIN)
    env.finish()

    for slot, beat, offset, accepted, taken, before, after in timed:
        assert taken - accepted == WRITE_LATENCY - READ_ISSUE + offset
        rsp = log.response_at(taken + RSP_LATENCY)
        assert rsp is not None, f"word {(slot, beat)}: no answer"
        want = before if offset < 0 else after
        assert response_tuple(rsp) == state_tuple(want), \
            f"word {(slot, beat)}, read issued {offset:+d} from the write: answer " \
            f"{response_tuple(rsp)[1:]}, expected {state_tuple(want)[1:]}"
        assert after.flags != before.flags
        events = [cycle for cycle, _ in log.finals_of(slot, beat)]
        assert events == [accepted + EVENT_LATENCY], f"word {(slot, beat)}: events {events}"
        if offset == 0:
            assert taken + READ_ISSUE in log.bypass, f"word {(slot, beat)}: no bypass"

    for kind, side, final, other in neighbours:
        key = (final["slot"], final["beat"])
        events = [cycle for cycle, _ in log.finals_of(*key)]
        assert events == [final["accepted"] + EVENT_LATENCY], \
            f"{kind} {side:+d}: word {key} events {events}"
        other_events = [cycle for cycle, _ in log.finals_of(*other)]
        if kind == "scrub":
            assert not other_events
        else:
            assert other_events == [events[0] + side], \
                f"{kind} {side:+d}: events {events} and {other_events}"
    for final, taken in scrubbed:
        assert final["accepted"] + MERGE_ISSUE == taken + READ_ISSUE + ISSUE_TO_WRITE
        assert final["accepted"] + MERGE_ISSUE in log.bypass, "final merge met no scrub write"
    scrubs = sum(kind == "scrub" for kind, _, _, _ in neighbours) + len(scrubbed)
    assert env.counts["corrected"] == scrubs, f"{env.counts['corrected']} corrected, {scrubs} scrubs"
    dut._log.info(f"{len(timed)} timed read-backs, {len(neighbours)} neighbouring writes, "
                  f"{len(scrubbed)} merges into a scrub, {env.event_checks} events and "
                  f"{env.rsp_checks} read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_free_near_final_write(dut):
    """A free before a final write drops it, its event and its successor, and counts each once."""
    env, log = await start_logged(dut)
    rng = random.Random(random.getrandbits(32))
    slots = iter(range(150, NUM_SLOTS))
    cases = []

    for offset in (-2, -1, 0, 1, 2):
        for spacing in (FORWARD_SPACING, FORWARD_SPACING + 3):
            slot = next(slots)
            beat = rng.choice(words_of(slot))
            dtype = rng.choice(NARROW_TYPES)
            env.send(make_beat(slot, 0, beat, OP_SUM, 0, [0] * LANES, 2, dtype=dtype))
            await env.drain(extra=SHORT_DRAIN)
            stale_before = env.counts["stale"]

            final = make_beat(slot, 0, beat, OP_SUM, 0,
                              one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)), 2,
                              dtype=dtype)
            successor = make_beat(slot, 0, beat, OP_SUM, 0,
                                  truncated_lanes(benign_lanes(rng), rng.randrange(LANES)), 2,
                                  poison=1, dtype=dtype, gap=spacing - 1)
            env.send(final)
            env.send(successor)
            await env.wait_accept()
            write = final["accepted"] + WRITE_LATENCY
            env.free_schedule[write + offset] = (slot, 1)
            await env.drain(extra=SHORT_DRAIN)
            stale = env.counts["stale"] - stale_before

            # The new generation starts from a clear word
            fresh = make_beat(slot, 1, beat, OP_SUM, 0, benign_lanes(rng), 1, dtype=dtype)
            env.send(fresh)
            await env.drain(extra=SHORT_DRAIN)
            env.read(slot, beat, tag=2)
            await env.drain(extra=SHORT_DRAIN)
            cases.append((slot, beat, offset, spacing, write, stale,
                          [cycle for cycle, _ in log.finals_of(slot, beat, 0)],
                          [cycle for cycle, _ in log.finals_of(slot, beat, 1)],
                          fresh["accepted"]))
    env.finish(stale_from_optional=True)

    # The successor always writes after the free
    for slot, beat, offset, spacing, write, stale, old_events, new_events, fresh in cases:
        dropped = offset < 0
        want_events = [] if dropped else [write + 1]
        want_stale = int(dropped) + 1
        assert old_events == want_events and stale == want_stale, \
            f"free {offset:+d} from the write, successor {spacing} behind: events " \
            f"{old_events} (expected {want_events}), {stale} stale (expected {want_stale})"
        assert new_events == [fresh + EVENT_LATENCY], f"new generation events {new_events}"
        assert env.model.expected[(slot, beat)][-1].narrowed == 0
    dut._log.info(f"{len(cases)} frees around a final write, {env.counts['stale']} stale, "
                  f"{env.event_checks} events checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_poison_report_before_final_event(dut):
    """An uncorrectable error found by a final merge is reported a cycle before its event."""
    env, log = await start_logged(dut)
    rng = random.Random(random.getrandbits(32))
    slots = [330, 331, 332, 333]
    for slot in slots:
        await env.free(slot, rng.randrange(1, 16))
    await env.wait_cycles(2)

    kinds = ["double", "meta_double", "clean", "single"]
    words = [(slot, beat) for slot in slots for beat in words_of(slot)]
    types = {word: rng.choice(NARROW_TYPES) for word in words}
    for slot, beat in words:
        env.send(make_beat(slot, env.model.gen[slot], beat, OP_SUM, 0, [0] * LANES, 2,
                           dtype=types[(slot, beat)]))
    await env.drain(extra=SHORT_DRAIN)

    # Errors in runs, so that reports and events of neighbouring words overlap
    plan = {}
    for index, (slot, beat) in enumerate(words):
        kind = kinds[(index // 2) % len(kinds)]
        plan[(slot, beat)] = kind
        if kind == "double":
            pair = rng.randrange(16)
            env.flip(slot, beat, pair * PAIR_BITS + 3, pair * PAIR_BITS + 40)
            env.model.inject(slot, beat, "double")
        elif kind == "meta_double":
            env.flip(slot, beat, meta_bit("count", 0), meta_bit("flags", 2))
            env.model.inject(slot, beat, "meta_double")
        elif kind == "single":
            env.flip(slot, beat, data_bit(rng.randrange(LANES), rng.randrange(32)))
            env.model.inject(slot, beat, "single")

    for slot, beat in words:
        dtype = types[(slot, beat)]
        env.send(make_beat(slot, env.model.gen[slot], beat, OP_SUM, 0,
                           one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)), 2,
                           dtype=dtype))
    await env.drain(extra=SHORT_DRAIN)

    # Words lost to a metadata error raise a poisoned event with every merge,
    # and report nothing more
    reports = len(log.poisons)
    for slot, beat in words:
        if plan[(slot, beat)] == "meta_double":
            env.send(make_beat(slot, env.model.gen[slot], beat, OP_SUM, 0, benign_lanes(rng), 2,
                               dtype=types[(slot, beat)]))
    await env.drain(extra=SHORT_DRAIN)
    assert len(log.poisons) == reports

    # A free in the write cycle or the one after leaves both with the old
    # generation
    freed_words = []
    for offset, slot in ((0, 334), (1, 335)):
        gen = env.model.gen[slot]
        beat = words_of(slot)[0]
        dtype = rng.choice(NARROW_TYPES)
        env.send(make_beat(slot, gen, beat, OP_SUM, 0, [0] * LANES, 2, dtype=dtype))
        await env.drain(extra=SHORT_DRAIN)
        env.flip(slot, beat, 5 * PAIR_BITS + 1, 5 * PAIR_BITS + 2)
        env.model.inject(slot, beat, "double")
        final = make_beat(slot, gen, beat, OP_SUM, 0,
                          one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)), 2,
                          dtype=dtype)
        env.send(final)
        await env.wait_accept()
        write = final["accepted"] + WRITE_LATENCY
        env.free_schedule[write + offset] = (slot, (gen + 1) & 0xF)
        await env.drain(extra=SHORT_DRAIN)
        plan[(slot, beat)] = "double"
        freed_words.append((slot, gen, write))
    env.finish()

    for slot, gen, write in freed_words:
        assert (write, slot, gen) in log.poisons, f"no poison report of slot {slot} gen {gen}"
    reports = len(log.poisons)
    doubles = sum(kind in ("double", "meta_double") for kind in plan.values())
    assert reports == doubles, f"{reports} poison reports for {doubles} uncorrectable errors"
    events = {cycle: evt for cycle, evt in log.finals}
    for cycle, slot, gen in log.poisons:
        evt = events.get(cycle + 1)
        assert evt is not None, f"poison report of slot {slot} in cycle {cycle}, no event after it"
        assert (evt["slot"], evt["gen"], evt["poison"]) == (slot, gen, 1), \
            f"poison report of slot {slot} gen {gen} in cycle {cycle}, then event {evt['slot']} " \
            f"gen {evt['gen']} poison {evt['poison']}"
        assert plan[(evt["slot"], evt["beat"])] in ("double", "meta_double")
    overlaps = sum(cycle in events for cycle, _, _ in log.poisons)
    assert overlaps >= 2, f"a poison report met another word's event in {overlaps} cycles"
    dut._log.info(f"{reports} poison reports, {overlaps} beside another event, "
                  f"{env.event_checks} events checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_store_and_corrected_final(dut):
    """Stores behind a flagged final merge write flags 0, and corrected final merges keep theirs."""
    env, log = await start_logged(dut)
    rng = random.Random(random.getrandbits(32))
    words = word_source(360)

    # A RESULT right behind the final merge, poisoned or not, and into a fresh word
    stores = []
    for spacing in (1, 3, 5, 8, 13):
        for poison in (0, 1):
            slot, beat = next(words)
            dtype = rng.choice(NARROW_TYPES)
            data = benign_lanes(rng)
            if poison:
                data = truncated_lanes(data, rng.randrange(LANES))
            env.send(make_beat(slot, 0, beat, OP_SUM, 0, [0] * LANES, 2, dtype=dtype))
            env.send(make_beat(slot, 0, beat, OP_SUM, 0,
                               one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)),
                               2, dtype=dtype, gap=rng.choice([0, 4])))
            env.send(make_beat(slot, 0, beat, OP_SUM, 0, data, 2, store=1, poison=poison,
                               dtype=dtype, gap=spacing - 1))
            stores.append((slot, beat))
    for poison in (0, 1):
        slot, beat = next(words)
        env.send(make_beat(slot, 0, beat, OP_SUM, 0, benign_lanes(rng), 2, store=1, poison=poison,
                           dtype=rng.choice(NARROW_TYPES)))
        stores.append((slot, beat))
    await env.drain(extra=SHORT_DRAIN)

    # One corrected error per word, found by the merge that makes it final
    corrected = []
    for kind in ("data", "check", "flags", "count", "final"):
        for dtype in NARROW_TYPES:
            slot, beat = next(words)
            env.send(make_beat(slot, 0, beat, OP_SUM, 0,
                               one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)),
                               2, dtype=dtype))
            corrected.append((slot, beat, dtype, kind))
    await env.drain(extra=SHORT_DRAIN)
    for slot, beat, dtype, kind in corrected:
        if kind == "data":
            bits = [data_bit(rng.randrange(LANES), rng.randrange(32))]
        elif kind == "check":
            bits = [check_bit(rng.randrange(16), rng.randrange(8))]
        else:
            bits = [meta_bit(kind, 0)]
        env.flip(slot, beat, *bits)
        env.model.inject(slot, beat, "single" if kind in ("data", "check") else "meta_single")
    for slot, beat, dtype, _ in corrected:
        env.send(make_beat(slot, 0, beat, OP_SUM, 0,
                           one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)), 2,
                           dtype=dtype))
    await env.drain(extra=SHORT_DRAIN)

    for slot, beat in stores + [(slot, beat) for slot, beat, _, _ in corrected]:
        env.read(slot, beat, tag=1)
    await env.drain(extra=SHORT_DRAIN)
    env.finish()

    for key in stores:
        events = env.model.expected[key]
        assert events[-1].flags == 0 and env.model.words[key].stored == 1
        assert len(log.finals_of(*key)) == len(events)
    raised = 0
    for slot, beat, _, _ in corrected:
        events = env.model.expected[(slot, beat)]
        assert len(events) == 1 and len(log.finals_of(slot, beat)) == 1
        raised += int(events[0].narrowed != 0)
    assert raised >= len(corrected) // 2, f"only {raised} corrected words with narrowing flags"
    assert env.counts["corrected"] == len(corrected), env.counts
    dut._log.info(f"{len(stores)} stores, {len(corrected)} corrected final merges, "
                  f"{env.event_checks} events and {env.rsp_checks} read-backs checked")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_near_final_event(dut):
    """Reset in the write cycle or in the event cycle leaves no event after it."""
    env, log = await start_logged(dut, ScheduledResetEnv)
    rng = random.Random(random.getrandbits(32))
    slot = 470
    cases = []

    # Reset for one cycle, from the cycle before the write to the cycle
    # after the event. A second word is one cycle behind the first.
    for index, offset in enumerate((-1, 0, 1, 2)):
        beats = words_of(slot + index)
        dtype = rng.choice(NARROW_TYPES)
        for beat in beats[:2]:
            env.send(make_beat(slot + index, 0, beat, OP_SUM, 0, [0] * LANES, 2, dtype=dtype))
        await env.drain(extra=SHORT_DRAIN)
        items = [make_beat(slot + index, 0, beat, OP_SUM, 0,
                           one_lane(rng.choice(raising_values(dtype)), rng.randrange(LANES)), 2,
                           dtype=dtype) for beat in beats[:2]]
        for item in items:
            env.send(item)
        await env.wait_accept()
        write = items[0]["accepted"] + WRITE_LATENCY
        env.reset_schedule[write + offset] = 1
        while env.released is None or env.released <= write + offset:
            await env.wait_cycles(1)
        await env.wait_cycles(SHORT_DRAIN)
        cases.append((slot + index, beats[:2], write, offset, env.released))

        # Both words start again from clear
        env.send(make_beat(slot + index, 0, beats[0], OP_SUM, 0, benign_lanes(rng), 1,
                           dtype=dtype))
        await env.drain(extra=SHORT_DRAIN)
        env.read(slot + index, beats[1], tag=3)
        await env.drain(extra=SHORT_DRAIN)
    env.finish()

    reset_cycles = [cycle for cycle, _, _, _ in log.reset_cycles]
    ready_in_reset = [cycle for cycle, beat_ready, rd_ready, _ in log.reset_cycles
                      if beat_ready or rd_ready]
    assert not ready_in_reset, f"a port was ready in reset cycles {ready_in_reset}"
    for case_slot, beats, write, offset, released in cases:
        start = write + offset
        assert start in reset_cycles and released == start + 1
        for index, beat in enumerate(beats):
            seen = [cycle for cycle, _ in log.finals_of(case_slot, beat)
                    if cycle <= released + SHORT_DRAIN]
            before = [write + index + 1] if write + index + 1 < start else []
            assert seen == before, \
                f"reset {offset:+d} from the write: events of word {beat} in cycles {seen}, " \
                f"expected {before}"
    in_reset = [cycle for cycle, _, _, final_valid in log.reset_cycles if final_valid]
    dut._log.info(f"{len(cases)} resets near a final write, final-beat valid in reset cycles "
                  f"{in_reset}, {env.event_checks} events checked")


# ==============================================================================
# Ready entry in the last place of a full collision queue
# ==============================================================================

# Beats of the chained word, enough to fill the queue and keep it full
FILL_CHAIN = 40


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ready_entry_full_queue(dut):
    """A beat held by a read-back while a chain fills the queue, at every place in the chain."""
    env = BankEnv(dut)
    await env.start()
    rng = random.Random(random.getrandbits(32))
    probe_slot = 300

    # The read-back arrives with the probe beat at the priority stage, so
    # that the beat waits in the queue as a ready entry
    def hold_probe(item, cycle):
        if item.get("probe"):
            env.read(probe_slot, rng.choice(words_of(probe_slot)), tag=rng.getrandbits(3), gap=1)

    env.on_accept = hold_probe
    probes = 0
    for place in range(FILL_CHAIN):
        slot = 200 + place
        chain_word, probe_word = rng.sample(words_of(slot), 2)
        op, is_int = rng.choice(OPS)
        for index in range(FILL_CHAIN):
            if index == place:
                probe = make_beat(slot, 0, probe_word, op, is_int, lanes_for(rng, op, is_int), 1)
                probe["probe"] = True
                env.send(probe)
                probes += 1
            env.send(make_beat(slot, 0, chain_word, op, is_int, lanes_for(rng, op, is_int),
                               FILL_CHAIN))
        await env.drain()
        for beat in (chain_word, probe_word):
            env.read(slot, beat, tag=2)
        await env.drain(extra=20)
    env.on_accept = None
    missing = env.finish()
    assert missing == 0, f"{missing} optional events missing"
    assert env.ready_low_cycles > 0, "the queue never filled"
    assert len(env.rd_cycles) == 3 * probes, f"{len(env.rd_cycles)} read-backs taken"
    dut._log.info(f"{probes} held beats, {env.event_checks} final events and "
                  f"{env.rsp_checks} read-backs checked")
