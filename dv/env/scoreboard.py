# ==============================================================================
# scoreboard.py : egress packets against the node model
# ==============================================================================

import logging


class Scoreboard:
    """Matches every egress packet to one expected packet of the model.

    Packets on different egress ports have no specified order, so matching is
    by opcode, direction, group, sequence and destination set, first come
    first served among equal keys.
    """

    def __init__(self, model, log=None):
        self.log = log or logging.getLogger("cocotb.scoreboard")
        self.pending = []
        self.unmatched = []
        self.history = []
        self.errors = []
        self.listeners = []
        self.model = model
        model.listeners.append(self.add_expected)

    def clear(self):
        self.pending = []
        self.unmatched = []
        self.history = []

    def add_expected(self, expected):
        for packet in self.unmatched:
            if self._fits(expected, packet):
                self.unmatched.remove(packet)
                self._match(expected, packet)
                return
        self.pending.append(expected)

    def add_packet(self, packet):
        self.history.append(packet)
        for expected in self.pending:
            if self._fits(expected, packet):
                self.pending.remove(expected)
                self._match(expected, packet)
                break
        else:
            self.unmatched.append(packet)
        for listener in list(self.listeners):
            listener(packet)

    @staticmethod
    def _fits(expected, packet) -> bool:
        header = packet.header
        want = expected.header
        if (header.opcode, header.direction, header.group, header.seq) != \
                (want.opcode, want.direction, want.group, want.seq):
            return False
        return packet.destinations() == expected.destinations()

    def _match(self, expected, packet):
        expected.packet = packet
        problems = expected.check(packet)
        if problems:
            message = f"{packet.describe()} as {expected.kind}: " + "; ".join(problems)
            self.errors.append(message)
            self.log.error(message)
        if expected.on_sent is not None:
            expected.on_sent(packet.discard)

    def report(self) -> list:
        """Every mismatch, unexpected packet and missing packet so far."""
        problems = list(self.errors)
        for packet in self.unmatched:
            problems.append(f"unexpected packet: {packet.describe()}")
        for expected in self.pending:
            problems.append(f"missing packet: {expected.describe()}")
        return problems
