# ==============================================================================
# traffic.py : children and parent of one group
# ==============================================================================

import cocotb
import numpy as np

from model import OUTSTANDING, DType
from model.numeric import NUMPY_TYPE

from .data import values_for
from .inr import ports_of


class GroupTraffic:
    """Runs operations of one group as its children and its parent would.

    A child contributes to s + 4 only after it has seen the result of s. The
    parent answers every upward partial with a RESULT of its own making.
    """

    def __init__(self, inr, gid: int, seqs, counts, exact: bool = True, spread: int = 0,
                 lockstep: bool = False, parent_delay: int = 0, data=None):
        self.inr = inr
        self.gid = gid
        self.seqs = list(seqs)
        self.config = inr.config_of(gid)
        self.ports = ports_of(self.config.children)
        self.spread = spread
        self.lockstep = lockstep
        self.parent_delay = parent_delay
        self.counts = {seq: counts[index % len(counts)] for index, seq in enumerate(self.seqs)}
        rng = inr.np_rng
        self.data = data or {
            seq: {port: values_for(rng, self.config.dtype, self.config.operator, self.counts[seq], exact)
                  for port in self.ports}
            for seq in self.seqs
        }
        self.transfers = []
        self.results = {}
        self.tasks = []

    async def _child(self, port: int, offsets):
        for index, seq in enumerate(self.seqs):
            if index >= OUTSTANDING:
                await self.inr.wait_multicast(self.gid, self.seqs[index - OUTSTANDING], timeout=200_000)
            if offsets[index]:
                await self.inr.cycles(offsets[index])
            transfer = await self.inr.contribute(port, self.gid, seq, self.data[seq][port], wait=False)
            self.transfers.append(transfer)

    async def _parent(self):
        rng = self.inr.np_rng
        for seq in self.seqs:
            partial = await self.inr.expect_up(self.gid, seq, timeout=200_000)
            result = self.parent_answer(rng, partial)
            self.results[seq] = result
            if self.parent_delay:
                await self.inr.cycles(int(rng.integers(0, self.parent_delay + 1)))
            await self.inr.parent_result(self.gid, seq, result, wait=False)

    def parent_answer(self, rng, partial):
        """The parent's final result: this node's partial merged with another subtree's."""
        dtype = self.config.dtype
        if dtype == DType.INT32:
            other = rng.integers(-1000, 1000, len(partial)).astype(np.int64)
            return ((partial.astype(np.int64) + other) & 0xFFFFFFFF).astype(np.uint32).view(np.int32)
        other = rng.integers(-64, 64, len(partial)).astype(np.float32)
        combined = (partial.astype(np.float32) + other).astype(np.float32)
        return combined.astype(NUMPY_TYPE[dtype])

    async def run(self, timeout: int = 400_000):
        rng = self.inr.rng
        start = [rng.randrange(self.spread + 1) for _ in self.ports] if not self.lockstep else None
        for position, port in enumerate(self.ports):
            if self.lockstep:
                offsets = [0] * len(self.seqs)
            else:
                offsets = [start[position] if index == 0 else rng.randrange(self.spread + 1)
                           for index in range(len(self.seqs))]
            self.tasks.append(cocotb.start_soon(self._child(port, offsets)))
        if not self.config.root:
            self.tasks.append(cocotb.start_soon(self._parent()))
        for task in self.tasks:
            await task
        for seq in self.seqs:
            await self.inr.wait_multicast(self.gid, seq, timeout=timeout)


    def stop(self):
        for task in self.tasks:
            task.cancel()


async def run_groups(traffics):
    tasks = [cocotb.start_soon(traffic.run()) for traffic in traffics]
    for task in tasks:
        await task

