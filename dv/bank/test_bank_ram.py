# ==============================================================================
# test_bank_ram.py : accumulator reads that meet a write of their word
# ==============================================================================

import random
from itertools import product

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from bank_model import LANES, OP_MAX, OP_SUM, PAIR_BITS, RDRSP, unpack, unpack_lanes
from test_bank import (TIMEOUT_US, BankEnv, exact_lanes, int_lanes, make_beat, response_tuple,
                       state_tuple, value, words_of)

# Cycles from the handshake to the issue stage, and from issue to write
READ_ISSUE = 1
MERGE_ISSUE = 3
WRITE_AGE = 10
RSP_LATENCY = 5


class BypassMonitor:
    """Cycles in which the bank replaced an accumulator read by the word
    written in the same cycle, cycles in which a read-back left its error to
    a merge behind it, and the read-back responses with their cycles."""

    def __init__(self, env):
        self.env = env
        self.hits = []
        self.yields = []
        self.responses = []

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            if self.env.in_reset:
                continue
            if value(dut.u_bank.ram_bypass):
                self.hits.append(self.env.cycle)
            if value(dut.u_bank.read_back_yield):
                self.yields.append(self.env.cycle)
            if value(dut.o_rsp_valid):
                self.responses.append((self.env.cycle, unpack(RDRSP, value(dut.o_rsp))))


async def start(dut):
    env = BankEnv(dut)
    await env.start()
    monitor = BypassMonitor(env)
    cocotb.start_soon(monitor.run())
    return env, monitor


def response_at(monitor, cycle):
    for seen, rsp in monitor.responses:
        if seen == cycle:
            return rsp
    return None


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_back_meets_merge_write(dut):
    """A read-back issued in the cycle that a merge writes its word returns that merge's result."""
    env, monitor = await start(dut)
    rng = random.Random(random.getrandbits(32))
    slot = 70
    cases = []

    for index, beat in enumerate(words_of(slot)):
        op, is_int = [(OP_SUM, 0), (OP_MAX, 1)][index % 2]
        children = 2 + index % 2

        def lanes():
            return int_lanes(rng) if is_int else exact_lanes(rng)

        env.send(make_beat(slot, 0, beat, op, is_int, lanes(), children))
        await env.drain(extra=20)

        # The read-back is taken one cycle before the merge's write, so it
        # issues in the write cycle
        states = []
        env.on_accept = lambda item, cycle: states.append(env.model.words[(slot, beat)].copy())
        env.send(make_beat(slot, 0, beat, op, is_int, lanes(), children))
        env.read(slot, beat, tag=index % 8, gap=MERGE_ISSUE + WRITE_AGE - READ_ISSUE)
        await env.drain(extra=20)
        env.on_accept = None
        cases.append((beat, env.accept_cycles[-1], env.rd_cycles[-1], states[0]))

    env.finish()
    for beat, accepted, taken, state in cases:
        assert taken - accepted == MERGE_ISSUE + WRITE_AGE - READ_ISSUE, \
            f"word {beat}: read-back taken {taken - accepted} cycles after the merge"
        assert taken + READ_ISSUE in monitor.hits, \
            f"word {beat}: no bypass in the read-back's issue cycle"
        rsp = response_at(monitor, taken + RSP_LATENCY)
        assert rsp is not None, f"word {beat}: no response"
        got = (unpack_lanes(rsp["data"]), rsp["final"], rsp["poison"], rsp["flags"])
        want = (state.data, state.final, state.poison, state.flags)
        assert got == want, f"word {beat}: read-back returned {got[1:]}, expected {want[1:]}"
    assert len(monitor.hits) == len(cases), f"bypass in cycles {monitor.hits}"


# Read-back issue cycles swept around the first write of a word
FIRST_WRITE_OFFSETS = range(-3, 4)


def clear_answer():
    """Answer to a read-back of a word with its valid bit clear."""
    # A read-back names no operator, so the clear word answers with zero
    # data, as the environment's response check takes it
    return ([0] * LANES, 0, 0, 0, 0)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_back_meets_first_write(dut):
    """A read-back that meets the first write of a word since a free returns the clear word."""
    env, monitor = await start(dut)
    rng = random.Random(random.getrandbits(32))
    slot = 74
    beats = words_of(slot)
    meeting = MERGE_ISSUE + WRITE_AGE - READ_ISSUE
    gen = 0
    cases = []

    sweep = product(FIRST_WRITE_OFFSETS, [(OP_SUM, 0), (OP_MAX, 1)], (1, 2))
    for index, (offset, (op, is_int), children) in enumerate(sweep):
        beat = beats[index % len(beats)]
        key = (slot, beat)

        def lanes():
            return int_lanes(rng) if is_int else exact_lanes(rng)

        # Old word of the previous generation left in the RAM
        env.send(make_beat(slot, gen, beat, op, is_int, lanes(), 1))
        await env.drain(extra=20)
        gen = (gen + 1) & 0xF
        await env.free(slot, gen)
        await env.wait_cycles(2)
        assert key not in env.model.words, f"word {beat} not clear after the free"

        # First merge since the free, with the read-back issued offset
        # cycles from its write
        states = []
        env.on_accept = lambda item, cycle: states.append(env.model.words[key].copy())
        env.send(make_beat(slot, gen, beat, op, is_int, lanes(), children))
        env.read(slot, beat, tag=index % 8, gap=meeting + offset)
        await env.drain(extra=20)
        env.on_accept = None
        cases.append((beat, offset, env.accept_cycles[-1], env.rd_cycles[-1], states[0]))

    env.finish()
    meetings = 0
    for beat, offset, accepted, taken, state in cases:
        name = f"word {beat}, read-back {offset:+d} from the first write"
        assert taken - accepted == meeting + offset, \
            f"{name}: read-back taken {taken - accepted} cycles after the merge"
        if offset == 0:
            assert taken + READ_ISSUE in monitor.hits, f"{name}: no bypass in the issue cycle"
            meetings += 1
        rsp = response_at(monitor, taken + RSP_LATENCY)
        assert rsp is not None, f"{name}: no response"
        want = clear_answer() if offset <= 0 else state_tuple(state)
        got = response_tuple(rsp)
        assert got == want, f"{name}: read-back returned {got[1:]} lane 0 {got[0][0]:#010x}, " \
            f"expected {want[1:]} lane 0 {want[0][0]:#010x}"
    assert len(monitor.hits) == meetings, f"bypass in cycles {monitor.hits}"
    dut._log.info(f"{len(cases)} read-backs at offsets {list(FIRST_WRITE_OFFSETS)}, "
                  f"{meetings} met the first write")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_merge_meets_scrub_write(dut):
    """A merge issued in the cycle that a read-back scrubs its word merges into the repaired word."""
    env, monitor = await start(dut)
    rng = random.Random(random.getrandbits(32))
    slot = 90
    beats = words_of(slot)
    cases = []

    errors = [
        ("single", [5 * PAIR_BITS + 9]),
        ("single", [12 * PAIR_BITS + 66]),
        ("double", [3 * PAIR_BITS + 1, 3 * PAIR_BITS + 40]),
        ("single", [PAIR_BITS + 2]),
    ]
    for beat, (kind, bits) in zip(beats, errors):
        env.send(make_beat(slot, 0, beat, OP_SUM, 0, exact_lanes(rng), 2))
        await env.drain(extra=20)
        env.flip(slot, beat, *bits)
        env.model.inject(slot, beat, kind)

        # The read-back writes the word back ten cycles after it issues,
        # and the merge issues in that cycle
        env.read(slot, beat, tag=1)
        env.send(make_beat(slot, 0, beat, OP_SUM, 0, exact_lanes(rng), 2,
                           gap=READ_ISSUE + WRITE_AGE - MERGE_ISSUE))
        await env.drain(extra=20)
        cases.append((beat, env.rd_cycles[-1], env.accept_cycles[-1]))

    for beat in beats[:len(errors)]:
        env.read(slot, beat, tag=2)
    await env.drain()
    env.finish()

    for beat, taken, accepted in cases:
        assert accepted - taken == READ_ISSUE + WRITE_AGE - MERGE_ISSUE, \
            f"word {beat}: merge taken {accepted - taken} cycles after the read-back"
        assert accepted + MERGE_ISSUE in monitor.hits, \
            f"word {beat}: no bypass in the merge's issue cycle"
    assert len(monitor.hits) == len(cases), f"bypass in cycles {monitor.hits}"
    assert env.counts["corrected"] == 3 and env.counts["uncorrectable"] == 1, env.counts


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_merge_behind_scrub(dut):
    """A merge that reads a word before a read-back of it writes it back counts the error once."""
    env, monitor = await start(dut)
    rng = random.Random(random.getrandbits(32))
    slot = 110
    beats = words_of(slot)
    cases = []

    # Beat and read-back gaps that put the merge's issue 1 to 9 cycles after
    # the read-back's
    timings = [(0, 1), (0, 0)] + [(gap, 0) for gap in range(1, 8)]
    for index, (beat_gap, read_gap) in enumerate(timings):
        beat = beats[index % len(beats)]
        kind = "double" if index % 4 == 3 else "single"
        bits = [7 * PAIR_BITS + 3] + ([7 * PAIR_BITS + 20] if kind == "double" else [])
        await env.free(slot, index & 0xF)
        env.send(make_beat(slot, index & 0xF, beat, OP_SUM, 0, exact_lanes(rng), 2))
        await env.drain(extra=20)
        env.flip(slot, beat, *bits)
        env.model.inject(slot, beat, kind)

        # A beat taken with the read-back waits a cycle in the port register,
        # so the merge is timed from its entry into the pipeline
        env.read(slot, beat, tag=3, gap=read_gap)
        item = make_beat(slot, index & 0xF, beat, OP_SUM, 0, exact_lanes(rng), 2, gap=beat_gap)
        env.send(item)
        await env.drain(extra=20)
        cases.append((beat, env.rd_cycles[-1], item["entered"]))
        env.read(slot, beat, tag=4)
        await env.drain(extra=20)

    env.finish()
    offsets = []
    for beat, taken, entered in cases:
        offset = (entered + MERGE_ISSUE) - (taken + READ_ISSUE)
        assert 0 < offset < WRITE_AGE, f"word {beat}: merge issued {offset} cycles after the read-back"
        assert entered + MERGE_ISSUE in monitor.yields, \
            f"word {beat}: the read-back {offset} cycles ahead did not leave its error to the merge"
        offsets.append(offset)
    assert not monitor.hits, f"bypass in cycles {monitor.hits}"
    dut._log.info(f"merges {offsets} cycles behind the read-back, counts {env.counts}")
