# ==============================================================================
# traffic.py : children and parent of one group
# ==============================================================================

import heapq

import cocotb
import numpy as np
from cocotb.triggers import Event

from model import (OUTSTANDING, Direction, DType, Header, NackReason, Opcode,
                   build_frame, from_bytes, to_bytes)
from model.numeric import NUMPY_TYPE

from .data import values_for
from .inr import ports_of, slice_of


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



# ------------------------------------------------------------------------------
# Lossy links
# ------------------------------------------------------------------------------


class Link:
    """Per-packet loss and duplication on one direction of every link of a group."""

    def __init__(self, rng, contribution: float = 0.0, result: float = 0.0, control: float = 0.0,
                 duplicate: float = 0.0):
        self.rng = rng
        self.loss = {Opcode.CONTRIBUTION: contribution, Opcode.RESULT: result}
        self.control = control
        self.duplicate = duplicate
        self.lost = {}
        self.duplicated = 0
        self.carried = 0

    def copies(self, opcode) -> int:
        loss = self.loss.get(opcode, self.control)
        if loss and self.rng.random() < loss:
            self.lost[Opcode(opcode).name] = self.lost.get(Opcode(opcode).name, 0) + 1
            return 0
        self.carried += 1
        if self.duplicate and self.rng.random() < self.duplicate:
            self.duplicated += 1
            return 2
        return 1


class ChildOperation:
    def __init__(self):
        self.sent = False
        self.outcome = None
        self.retries = 0
        self.next_retry = None
        self.result_cycle = None
        self.sends = []
        self.events = []

    def note(self, cycle: int, what: str, copies: int):
        fate = {0: " lost", 1: ""}.get(copies, f" x{copies}")
        self.events.append(f"{cycle} {what}{fate}")


class ParentOperation:
    def __init__(self):
        self.started = None
        self.result = None
        self.nacked = False
        self.requests = 0
        self.aborted = False


class TreeGroup:
    """Children and parent of one group, as tree neighbors behave over lossy links.

    A child resends its contribution when a retransmit request names it, when
    a NACK for no slot or window comes back, and when its own timeout passes.
    It keeps resending once per timeout until a RESULT (multicast or replay), an
    ABORT or a stale NACK ends its operation, so it never leaves before the
    engine does. With child_resends set, a child instead gives up after that
    many resends of its own. The answer to a retransmit request spends no
    resend, as a node answers its own parent's request at once and retries
    only at its own deadlines. The parent answers every partial with a RESULT,
    replays the stored RESULT for a repeated partial, NACKs a first partial
    now and then, and sends a retransmit request when a partial is late. Loss
    and duplication are drawn separately for each packet on each link, in
    both directions.
    """

    def __init__(self, inr, gid: int, seqs, count: int = 1, ingress: Link | None = None,
                 egress: Link | None = None, child_timeout: int = 2048, child_resends: int | None = None,
                 nack_delay: int = 256, parent_delay: int = 32, parent_timeout: int = 0,
                 parent_nack: float = 0.0, exact: bool = True):
        self.inr = inr
        self.gid = gid
        self.seqs = list(seqs)
        self.config = inr.config_of(gid)
        self.ports = ports_of(self.config.children)
        self.count = count
        self.ingress = ingress or Link(inr.rng)
        self.egress = egress or Link(inr.rng)
        self.child_timeout = child_timeout
        self.child_resends = child_resends
        self.nack_delay = nack_delay
        self.parent_delay = parent_delay
        self.parent_timeout = parent_timeout
        self.parent_nack = parent_nack
        rng = inr.np_rng
        self.data = {seq: {port: values_for(rng, self.config.dtype, self.config.operator, count, exact)
                           for port in self.ports}
                     for seq in self.seqs}
        self.frames = {}
        self.children = {port: {seq: ChildOperation() for seq in self.seqs} for port in self.ports}
        self.parent = {seq: ParentOperation() for seq in self.seqs}
        self.waiting = {}
        self.actions = []
        self.order = 0
        self.changed = Event()
        self.replays = 0
        self.nacks = 0
        self.requests = 0
        self.task = None

    # --------------------------------------------------------------------------
    # Sending over the links
    # --------------------------------------------------------------------------

    def _later(self, cycle: int, action):
        self.order += 1
        heapq.heappush(self.actions, (cycle, self.order, action))

    def _frame(self, port: int, seq: int):
        key = (port, seq)
        if key not in self.frames:
            self.frames[key] = self.inr.contribution_frame(port, self.gid, seq, self.data[seq][port])
        return self.frames[key]

    def _contribute(self, port: int, seq: int, why: str = "first"):
        operation = self.children[port][seq]
        operation.sent = True
        if why != "answer":
            operation.next_retry = self.inr.cycle + self.child_timeout
        self.waiting[(port, seq)] = operation
        copies = self.ingress.copies(Opcode.CONTRIBUTION)
        operation.note(self.inr.cycle, why, copies)
        for _ in range(copies):
            operation.sends.append(self.inr.queue(slice_of(port), self._frame(port, seq)))

    def _resend(self, port: int, seq: int, why: str):
        operation = self.children[port][seq]
        if operation.outcome is not None or not operation.sent:
            return
        if why == "retry":
            operation.retries += 1
        self._contribute(port, seq, why)

    def _send_down(self, frame, opcode):
        for _ in range(self.ingress.copies(opcode)):
            self.inr.queue(slice_of(self.config.parent_port), frame)

    def _parent_result(self, seq: int):
        result = self.parent[seq].result
        header = Header(opcode=Opcode.RESULT, dtype=self.config.dtype, operator=self.config.operator,
                        direction=Direction.DOWN, group=self.gid, seq=seq, rank=0, count=len(result))
        self._send_down(build_frame(header, to_bytes(result, self.config.dtype)), Opcode.RESULT)

    def _parent_control(self, opcode, seq: int, reason=NackReason.NONE):
        frame = self.inr.control_frame(opcode, self.gid, seq, 0, Direction.DOWN, reason)
        self._send_down(frame, opcode)

    # --------------------------------------------------------------------------
    # Receiving from the engine
    # --------------------------------------------------------------------------

    def _on_packet(self, packet):
        header = packet.header
        if header.group != self.gid or header.seq not in self.parent:
            return
        if packet.discard:
            return
        if header.direction == Direction.DOWN:
            for port in packet.destinations():
                if port in self.children:
                    copies = self.egress.copies(header.opcode)
                    self.children[port][header.seq].note(self.inr.cycle, Opcode(header.opcode).name, copies)
                    for _ in range(copies):
                        self._child_receive(port, header)
        elif not self.config.root and self.config.parent_port in packet.destinations():
            for _ in range(self.egress.copies(header.opcode)):
                self._parent_receive(header, packet)

    def _child_receive(self, port: int, header):
        operation = self.children[port][header.seq]
        opcode = header.opcode
        if opcode == Opcode.RESULT:
            if operation.outcome is None:
                operation.outcome = "result"
                operation.result_cycle = self.inr.cycle
        elif opcode == Opcode.ABORT:
            if operation.outcome is None:
                operation.outcome = "abort"
        elif opcode == Opcode.RETX_REQUEST:
            self._resend(port, header.seq, "answer")
        elif opcode == Opcode.NACK:
            if header.nack_reason == NackReason.STALE:
                if operation.outcome is None:
                    operation.outcome = "stale"
            elif operation.outcome is None:
                operation.next_retry = self.inr.cycle + self.nack_delay
        self.changed.set()

    def _parent_receive(self, header, packet):
        seq = header.seq
        operation = self.parent[seq]
        if header.opcode == Opcode.ABORT:
            operation.aborted = True
            return
        if header.opcode != Opcode.CONTRIBUTION or operation.aborted:
            return
        if operation.result is not None:
            self.replays += 1
            self._later(self.inr.cycle + self.parent_delay, lambda: self._parent_result(seq))
            return
        if self.parent_nack and not operation.nacked and self.inr.rng.random() < self.parent_nack:
            operation.nacked = True
            self.nacks += 1
            self._later(self.inr.cycle + self.parent_delay,
                        lambda: self._parent_control(Opcode.NACK, seq, NackReason.NO_SLOT))
            return
        partial = from_bytes(packet.payload, DType(header.dtype), header.count)
        operation.result = self.parent_answer(partial)
        self._later(self.inr.cycle + self.inr.rng.randrange(self.parent_delay + 1),
                    lambda: self._parent_result(seq))

    def parent_answer(self, partial):
        """This node's partial merged with another subtree's, in the group's type."""
        dtype = self.config.dtype
        if dtype == DType.INT32:
            return ((partial.astype(np.int64) + 3) & 0xFFFFFFFF).astype(np.uint32).view(np.int32)
        return (partial.astype(np.float32) + np.float32(3)).astype(NUMPY_TYPE[dtype])

    # --------------------------------------------------------------------------
    # Running
    # --------------------------------------------------------------------------

    def _tick(self, cycle: int):
        while self.actions and self.actions[0][0] <= cycle:
            _, _, action = heapq.heappop(self.actions)
            action()
        if cycle % 16:
            return
        for (port, seq), operation in list(self.waiting.items()):
            if operation.outcome is not None:
                del self.waiting[(port, seq)]
            elif operation.next_retry <= cycle:
                if self.child_resends is None or operation.retries < self.child_resends:
                    self._resend(port, seq, "retry")
                else:
                    operation.outcome = "gave_up"
                    operation.events.append(f"{cycle} gave up")
                    self.changed.set()
        if self.parent_timeout and not self.config.root:
            for seq, operation in self.parent.items():
                if operation.started is None or operation.result is not None or operation.aborted:
                    continue
                if operation.requests == 0 and cycle >= operation.started + self.parent_timeout:
                    operation.requests += 1
                    self.requests += 1
                    self._parent_control(Opcode.RETX_REQUEST, seq)

    def done(self, seq: int) -> bool:
        return all(self.children[port][seq].outcome is not None for port in self.ports)

    async def _children(self):
        for index, seq in enumerate(self.seqs):
            if index >= OUTSTANDING:
                older = self.seqs[index - OUTSTANDING]
                while not self.done(older):
                    self.changed.clear()
                    await self.changed.wait()
            self.parent[seq].started = self.inr.cycle
            for port in self.ports:
                self._contribute(port, seq)

    def start(self):
        self.inr.scoreboard.listeners.append(self._on_packet)
        self.inr.cycle_hooks.append(self._tick)
        self.task = cocotb.start_soon(self._children())

    def finished(self) -> bool:
        return all(self.done(seq) for seq in self.seqs)

    def stop(self):
        if self._on_packet in self.inr.scoreboard.listeners:
            self.inr.scoreboard.listeners.remove(self._on_packet)
        if self._tick in self.inr.cycle_hooks:
            self.inr.cycle_hooks.remove(self._tick)
        if self.task is not None:
            self.task.cancel()
