# ==============================================================================
# test_perf.py : throughput and latency against their targets
# ==============================================================================

import cocotb

from env import Inr, mask_of, slice_of
from env.data import exact_values
from model import HEADER_BYTES, OUTSTANDING, DType, Opcode

THROUGHPUT_TARGET = {"fp32": 2783, "bf16": 1392}
LATENCY_TARGET    = 48
MEASURE_CYCLES    = 20_000
WARMUP_CYCLES     = 3_000
ELEMENTS          = 1024
GROUPS            = 16
RANDOM_OFFSET     = 64


# ------------------------------------------------------------------------------
# Offered load
# ------------------------------------------------------------------------------


def figure(name: str, value):
    print(f"FIGURE {name} {value}", flush=True)


def payload_bits(transfers, start: int, end: int) -> int:
    """Payload bits of the beats accepted in cycles [start, end)."""
    total = 0
    for transfer in transfers:
        for beat, cycle in enumerate(transfer.accept_cycles):
            if start <= cycle < end:
                kept = bin(transfer.frame.beats[beat].keep).count("1")
                total += kept - (HEADER_BYTES if beat == 0 else 0)
    return total * 8


class Load:
    """64 children in 16 groups of four, one child of each group per slice."""

    def __init__(self, inr, first_gid: int, root: bool, lockstep: bool, dtype: str = "fp32"):
        self.inr = inr
        self.root = root
        self.lockstep = lockstep
        self.dtype = dtype
        self.gids = [first_gid + index for index in range(GROUPS)]
        element_type = {"fp32": DType.FP32, "bf16": DType.BF16}[dtype]
        self.pool = [exact_values(inr.np_rng, element_type, ELEMENTS) for _ in range(16)]
        self.transfers = []
        self.limit = {gid: None for gid in self.gids}
        self.issued = {gid: 0 for gid in self.gids}
        self.tasks = []

    def children(self, index: int) -> list:
        return [index, 16 + index, 32 + index, 48 + index]

    async def create(self):
        for index, gid in enumerate(self.gids):
            parent = 16 * (index % 4) + index // 4
            await self.inr.group_create(gid=gid, children=mask_of(self.children(index)), parent_port=parent,
                                        root=self.root, dtype=self.dtype, op="sum", quota=8, rank=index)

    async def _child(self, gid: int, port: int):
        inr = self.inr
        seq = 0
        while self.limit[gid] is None or seq <= self.limit[gid]:
            if seq >= OUTSTANDING:
                await inr.wait_multicast(gid, seq - OUTSTANDING, timeout=100_000)
            if not self.lockstep:
                await inr.cycles(inr.rng.randrange(1, RANDOM_OFFSET))
            data = self.pool[inr.rng.randrange(len(self.pool))]
            self.transfers.append(inr.queue(slice_of(port), inr.contribution_frame(port, gid, seq, data)))
            self.issued[gid] = max(self.issued[gid], seq)
            seq += 1

    async def _parent(self, gid: int):
        seq = 0
        while self.limit[gid] is None or seq <= self.limit[gid]:
            partial = await self.inr.expect_up(gid, seq, timeout=100_000)
            await self.inr.parent_result(gid, seq, partial, wait=False)
            seq += 1

    def start(self):
        for index, gid in enumerate(self.gids):
            for port in self.children(index):
                self.tasks.append(cocotb.start_soon(self._child(gid, port)))
            if not self.root:
                self.tasks.append(cocotb.start_soon(self._parent(gid)))

    async def stop(self):
        """Let every started operation complete, then stop."""
        for gid in self.gids:
            self.limit[gid] = self.issued[gid]
        for task in self.tasks:
            await task

    async def measure(self) -> float:
        inr = self.inr
        self.start()
        await inr.cycles(WARMUP_CYCLES)
        start = inr.cycle
        await inr.cycles(MEASURE_CYCLES)
        end = inr.cycle
        await self.stop()
        await inr.finish()
        return payload_bits(self.transfers, start, end) / (end - start)


# ------------------------------------------------------------------------------
# Throughput
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_throughput(dut):
    """At the root, 4 KiB FP32 contributions in lockstep and at random, then 2 KiB BF16 ones at random."""
    inr = Inr(dut, watchdog=1_000_000)
    await inr.start()
    results = {}
    for dtype, mode in (("fp32", "lockstep"), ("fp32", "random"), ("bf16", "random")):
        if results:
            await inr.reset()
            await inr.wait_initialized()
            await inr.configure()
        load = Load(inr, first_gid=600, root=True, lockstep=mode == "lockstep", dtype=dtype)
        await load.create()
        results[dtype, mode] = await load.measure()
        figure(f"throughput_{dtype}_{mode}", round(results[dtype, mode]))
    for (dtype, mode), value in results.items():
        target = THROUGHPUT_TARGET[dtype]
        assert value >= target, f"{dtype} {mode}: {value:.0f} payload bits per cycle, target {target}"


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_throughput_nonroot(dut):
    """FP32 throughput of the same load at a node that is not the root, with the parent answering at once."""
    inr = Inr(dut, watchdog=1_000_000)
    await inr.start()
    load = Load(inr, first_gid=700, root=False, lockstep=False)
    await load.create()
    value = await load.measure()
    figure("throughput_fp32_nonroot", round(value))


# ------------------------------------------------------------------------------
# Latency
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_latency(dut):
    """Cycles from the completing contribution's first beat to the first upstream beat."""
    inr = Inr(dut)
    await inr.start()
    await inr.group_create(gid=900, children=mask_of([0, 16]), parent_port=63, root=False, quota=8, rank=1)
    worst = 0
    for seq, count in enumerate([1, 24, 25, 200, 1024, 1024, 1024, 1024]):
        await inr.contribute(port=0, gid=900, seq=seq, data=exact_values(inr.np_rng, DType.FP32, count))
        await inr.cycles(200)
        last = await inr.contribute(port=16, gid=900, seq=seq, data=exact_values(inr.np_rng, DType.FP32, count))
        partial = await inr.expect_up(900, seq)
        upward = inr.arrivals[(Opcode.CONTRIBUTION, 900, seq)][0]
        latency = upward.start_cycle - last.start_cycle
        inr.log.info("seq %d, %d elements: %d cycles", seq, count, latency)
        worst = max(worst, latency)
        await inr.parent_result(900, seq, partial)
        await inr.wait_multicast(900, seq)
    figure("latency_cycles", worst)
    await inr.finish()
    assert worst <= LATENCY_TARGET, f"latency {worst} cycles, target {LATENCY_TARGET}"
