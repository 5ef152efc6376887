# ==============================================================================
# scoreboard.py : egress packets against the node model
# ==============================================================================

import logging

from model import FaultKind
from model.node import retry_bound

# Fault kinds whose record names the slot of an open operation
SLOT_FAULTS = (FaultKind.TRUNCATED, FaultKind.POISON, FaultKind.ABORT_RECEIVED, FaultKind.ABORT_TIMEOUT)


class Scoreboard:
    """Matches every egress packet to one expected packet of the model.

    Packets on different egress ports have no specified order, so matching is
    by opcode, direction, group, sequence and destination set, first come
    first served among equal keys. A packet that fits nothing is offered to
    the model as a timer step before it counts as unexpected.
    """

    def __init__(self, model, log=None):
        self.log = log or logging.getLogger("cocotb.scoreboard")
        self.pending = []
        self.unmatched = []
        self.history = []
        self.errors = []
        self.reported = 0
        self.listeners = []
        self.model = model
        model.listeners.append(self.add_expected)

    def clear(self):
        self.pending = []
        self.unmatched = []
        self.history = []

        # Mismatches that report() has returned are dropped, so a test that
        # resets between cases blames each on its own case only. The others
        # stay until a report, because a reset must not hide them.
        self.errors = self.errors[self.reported:]
        self.reported = 0

    @property
    def outstanding(self) -> list:
        return [expected for expected in self.pending if not expected.optional]

    def add_expected(self, expected):
        for packet in self.unmatched:
            if expected.fits(packet):
                self.unmatched.remove(packet)
                self._match(expected, packet)
                return
        self.pending.append(expected)

    def add_packet(self, packet):
        self.history.append(packet)
        if not self._take(packet):
            if not (self.model.observe(packet) and self._take(packet)):
                self.unmatched.append(packet)
        for listener in list(self.listeners):
            listener(packet)

    def _take(self, packet) -> bool:
        # Definite packets first, so an optional one never takes a packet that is
        # owed, and among those one whose time window holds the packet
        fitting = [expected for expected in self.pending if expected.fits(packet)
                   and not (expected.optional and expected.latest is not None
                            and packet.start_cycle > expected.latest)]
        if not fitting:
            return False

        def rank(expected):
            late = expected.latest is not None and packet.start_cycle > expected.latest
            return (expected.optional, late)
        expected = min(fitting, key=rank)
        self.pending.remove(expected)
        self._match(expected, packet)
        return True

    def _match(self, expected, packet):
        expected.packet = packet
        for other in expected.alternatives:
            if other in self.pending:
                self.pending.remove(other)
        problems = expected.check(packet)
        if problems:
            message = f"{packet.describe()} as {expected.kind}: " + "; ".join(problems)
            self.errors.append(message)
            self.log.error(message)
        if expected.on_packet is not None:
            expected.on_packet(packet)
        if expected.on_sent is not None:
            expected.on_sent(packet.discard)

    def settle(self):
        """Give up on optional packets that never came."""
        for expected in [expected for expected in self.pending if expected.optional]:
            self.pending.remove(expected)
            if expected.on_missing is not None:
                expected.on_missing()

    def report(self, now: int | None = None) -> list:
        """Every mismatch, unexpected and missing packet, and broken invariant so far."""
        self.settle()
        problems = list(self.errors)
        self.reported = len(self.errors)
        for packet in self.unmatched:
            problems.append(f"unexpected packet: {packet.describe()}")
        for expected in self.pending:
            problems.append(f"missing packet: {expected.describe()}")
        if now is not None:
            problems += self.invariant_problems(now)
        return problems

    # --------------------------------------------------------------------------
    # Invariants
    # --------------------------------------------------------------------------

    def invariant_problems(self, now: int) -> list:
        """Each child once per operation, and a result or abort within the retry bound."""
        problems = []
        for operation in self.model.operations:
            name = f"group {operation.gid} seq {operation.seq} opened at cycle {operation.opened}"
            if len(set(operation.senders)) != len(operation.senders):
                problems.append(f"{name}: a child counted twice ({operation.senders})")
            bound = operation.opened + retry_bound(operation.timeout)

            # A held multicast gets the control queue's drain too, although it can
            # also wait in the pending-send queue. The specification bounds that
            # wait in sends, not cycles, because it gives no time for a send to
            # read its beats back or for a cut-through send to receive them.
            limit = self.model.held_latest(bound)
            if limit is None:
                if now > bound and (operation.end_seen is None or operation.end_seen > bound):
                    problems.append(f"{name}: retry bound not checked, the egress is still held "
                                    f"at cycle {now}")
                continue
            if operation.outcome is None:
                if now > limit:
                    problems.append(f"{name}: still open at cycle {now}, past cycle {limit}")
                continue
            if operation.end_seen is None:
                if now > limit:
                    problems.append(f"{name}: {operation.outcome} never seen at the egress")
            elif operation.end_seen > limit:
                problems.append(f"{name}: {operation.outcome} seen at cycle {operation.end_seen}, "
                                f"past cycle {limit}")
        return problems

    def slot_problems(self, records) -> list:
        """Fault records naming one slot must come from operations that held it at different times."""
        held = {}
        for operation in self.model.operations:
            if operation.fault is not None and operation.fault in SLOT_FAULTS:
                held.setdefault((operation.fault, operation.gid, operation.seq), []).append(operation)
        owners = {}
        for kind, group, seq, slot, _ in records:
            candidates = held.get((kind, group, seq), [])
            if len(candidates) == 1:
                owners.setdefault(slot, []).append(candidates[0])
        problems = []
        for slot, operations in owners.items():
            operations.sort(key=lambda operation: operation.opened)
            for before, after in zip(operations, operations[1:]):
                if before.freed is None or after.opened < before.freed:
                    problems.append(f"slot {slot} reported for group {before.gid} seq {before.seq} and "
                                    f"group {after.gid} seq {after.seq} while both were open")
        return problems
