# ==============================================================================
# test_ram_reads.py : table reads that meet writes, and held lookups
# ==============================================================================

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import pipe_model as m
from test_alloc import new_bench

# Each case is the condition under which a unit takes a table entry from a
# bypass or a hold register instead of the RAM output
CASES = {
    "context written at read": lambda dut: (
        bit(dut.u_ctx.p2_valid_r) and bit(dut.u_ctx.ctx_written_at_read)),
    "track written at read": lambda dut: (
        bit(dut.u_track.u_decide.i_valid) and bit(dut.u_track.u_decide.hit_prev)
        and not bit(dut.u_track.u_decide.hit_last)),
    "return head written at read": lambda dut: (
        bit(dut.u_slot.u_free.head_bypass_r) and bit(dut.u_slot.u_free.waiting)),
    "ring read beside a write": lambda dut: (
        bit(dut.u_slot.u_free.issue) and bit(dut.u_slot.u_free.push)
        and not bit(dut.u_slot.u_free.i_sweep)),
    "owner written at lookup": lambda dut: (
        bit(dut.u_slot.u_owner.move) and not bit(dut.u_slot.u_owner.owner_held)
        and bit(dut.u_slot.u_owner.owner_bypass_r)),
    "owner held": lambda dut: (
        bit(dut.u_slot.u_owner.move) and bit(dut.u_slot.u_owner.owner_held)),
}


def bit(signal):
    return int(signal.value)


async def sample(dut, seen):
    while True:
        await FallingEdge(dut.i_clk)
        await ReadOnly()
        if not bit(dut.i_rst_n):
            continue
        for name, case in CASES.items():
            if case(dut):
                seen[name] += 1


def truncate(bench, port, slot, gen):
    bench.trunc_queue[port].append(dict(kind=m.SLOT_TRUNCATED, slot=slot, gen=gen))


@cocotb.test()
async def test_reads_that_meet_writes(dut):
    """Every table read in the cycle that writes its row, and owner lookups that wait."""
    bench = await new_bench(dut)
    seen = Counter()
    cocotb.start_soon(sample(dut, seen))

    # Fill the table, then return sixteen slots by poison. The aborts send
    # release events ahead of the owner lookups, which then wait.
    held = await bench.open_ops(m.SLOTS - 8)
    await bench.open_ops(8)
    assert bench.free_count() == 0
    await bench.abort_ops(held[:16])
    assert bench.free_count() == 16

    # A truncation of the slot's previous generation, looked up around the
    # cycle in which a contribution allocates the slot again
    await bench.create_spares(12)
    for offset in range(12):
        slot, gen = bench.model.free_list[0]
        gid, seq = bench.fresh_op()
        bench.contribute(gid, seq, 0, port=0)
        await bench.cycles(offset)
        truncate(bench, 1, slot, (gen - 1) % m.GEN_MODULO)
        await bench.settle()
        assert bench.slot_of(gid, seq) == (slot, gen), f"operation not opened on slot {slot}"
        await bench.abort_ops([(gid, seq)])

    # Two contributions to one operation, one to eight cycles apart, which
    # reads the context and track entry that the first one writes back
    await bench.create_spares(8)
    for gap in range(1, 9):
        gid, seq = bench.fresh_op()
        bench.contribute(gid, seq, 0, port=0)
        await bench.cycles(gap)
        bench.contribute(gid, seq, 1, port=2)
        await bench.settle()
        assert bench.model.group(gid).entries[seq % m.WINDOW].state == m.RETAIN

    dut._log.info("cases seen: " + ", ".join(f"{name} {seen[name]}" for name in CASES))
    missing = [name for name in CASES if not seen[name]]
    assert not missing, f"cases never seen: {missing}"
    bench.finish(minimum_decisions=m.SLOTS)
