# ==============================================================================
# fault_model.py : reference model of the fault queue and counters
# ==============================================================================

from collections import deque
from dataclasses import dataclass

PORTS = 4
BANKS = 4
QUEUE_DEPTH = 64
COUNTER_MASK = (1 << 32) - 1

# ==============================================================================
# Record and pulse layouts
# ==============================================================================

RECORD_FIELDS = (("kind", 5), ("group", 10), ("seq", 16), ("slot", 9), ("rank", 6))
RECORD_W = sum(width for _, width in RECORD_FIELDS)

INGRESS_PULSES = ("crc", "length", "opcode", "dtype", "op", "count", "membership",
                  "truncated", "overlength")
BANK_PULSES = ("corrected", "uncorrectable", "stale_beat")
PIPE_PULSES = ("membership", "dtype", "op", "count_mismatch", "nack_no_slot", "nack_window",
               "nack_stale", "duplicate", "ctrl_dropped", "unexpected", "replay", "abort",
               "retx_request", "resend")
EGRESS_PULSES = ("replay", "resend", "send_dropped", "discard")

# Pulse fields wider than one bit (an event can drop two control packets)
PULSE_WIDTHS = {"ctrl_dropped": 2}

# Counter names in index order, and the pulses each one counts
COUNTERS = (
    ("ECC_CORRECTED", (("bank", "corrected"),)),
    ("ECC_UNCORRECTABLE", (("bank", "uncorrectable"),)),
    ("STALE_BEATS", (("bank", "stale_beat"),)),
    ("HDR_CRC", (("ingress", "crc"),)),
    ("HDR_LENGTH", (("ingress", "length"),)),
    ("HDR_OPCODE", (("ingress", "opcode"),)),
    ("HDR_TYPE", (("ingress", "dtype"), ("pipe", "dtype"))),
    ("HDR_OPERATOR", (("ingress", "op"), ("pipe", "op"))),
    ("HDR_COUNT", (("ingress", "count"),)),
    ("HDR_MEMBERSHIP", (("ingress", "membership"), ("pipe", "membership"))),
    ("COUNT_MISMATCH", (("pipe", "count_mismatch"),)),
    ("TRUNCATED", (("ingress", "truncated"),)),
    ("OVERLENGTH", (("ingress", "overlength"),)),
    ("NACK_NO_SLOT", (("pipe", "nack_no_slot"),)),
    ("NACK_WINDOW", (("pipe", "nack_window"),)),
    ("NACK_STALE", (("pipe", "nack_stale"),)),
    ("DUPLICATES", (("pipe", "duplicate"),)),
    ("CTRL_DROPPED", (("pipe", "ctrl_dropped"),)),
    ("UNEXPECTED", (("pipe", "unexpected"),)),
    ("REPLAYS", (("egress", "replay"),)),
    ("ABORTS", (("pipe", "abort"),)),
    ("RETX_REQUESTS", (("pipe", "retx_request"),)),
    ("RESENDS", (("egress", "resend"),)),
    ("SEND_DROPPED", (("egress", "send_dropped"),)),
    ("DISCARDS", (("egress", "discard"),)),
)


@dataclass(frozen=True)
class Record:
    kind: int
    group: int
    seq: int
    slot: int
    rank: int

    def pack(self):
        value = 0
        for name, width in RECORD_FIELDS:
            value = (value << width) | getattr(self, name)
        return value

    @classmethod
    def unpack(cls, value):
        fields = {}
        for name, width in reversed(RECORD_FIELDS):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        return cls(**fields)


def amount(pulses, name):
    """Pulses of one name in a cycle, from a set of names or a dict of counts."""
    if isinstance(pulses, dict):
        return pulses.get(name, 0)
    return int(name in pulses)


def pack_pulses(names, pulses):
    """Pack the pulses of one cycle into a struct, first name in the top bits."""
    value = 0
    for name in names:
        width = PULSE_WIDTHS.get(name, 1)
        value = (value << width) | amount(pulses, name)
    return value


def pack_array(values, width):
    """Pack a list into a packed array, element 0 in the low bits."""
    result = 0
    for index, value in enumerate(values):
        result |= value << (index * width)
    return result


# ==============================================================================
# Model
# ==============================================================================

class FaultModel:
    """Cycle model of the queue as the specification states it."""

    def __init__(self):
        self.queue = deque()
        self.buffers = [deque() for _ in range(PORTS)]
        self.overflow = 0
        self.last_port = 0
        self.irq = False
        self.counts = [0] * len(COUNTERS)

    def expected_ready(self):
        """Ready vector for this cycle. Each ingress hands its records to a
        two-entry buffer and is ready while the buffer has a free entry."""
        return sum(1 << port for port in range(PORTS) if len(self.buffers[port]) < 2)

    def step(self, pipe_record, ing_records, ready, pop, irq_enable, ing_lost=0):
        """Advance one clock edge. pipe_record is None when not valid, ing_records
        holds the record each ingress offers or None, and ing_lost has a bit set
        for every ingress queue that lost a record. The queue takes the
        pipeline's record first, then the buffered records in round robin, and
        a record that meets a full queue is taken and lost."""
        self.irq = bool(self.queue) and irq_enable
        room = len(self.queue) < QUEUE_DEPTH or pop
        lost = bin(ing_lost).count("1")
        if pop:
            self.queue.popleft()
        record = pipe_record
        if record is None:
            for offset in range(1, PORTS + 1):
                port = (self.last_port + offset) % PORTS
                if self.buffers[port]:
                    record = self.buffers[port].popleft()
                    self.last_port = port
                    break
        if record is not None:
            if room:
                self.queue.append(record)
            else:
                lost += 1
        for port in range(PORTS):
            if ready >> port & 1 and ing_records[port] is not None:
                self.buffers[port].append(ing_records[port])
        self.overflow = (self.overflow + lost) & COUNTER_MASK

    def count(self, ingress, banks, pipe, egress):
        """Add one cycle of pulses, each argument a set of names or a dict of counts."""
        for index, (_, sources) in enumerate(COUNTERS):
            total = 0
            for source, name in sources:
                if source == "ingress":
                    total += sum(amount(pulses, name) for pulses in ingress)
                elif source == "bank":
                    total += sum(amount(pulses, name) for pulses in banks)
                elif source == "pipe":
                    total += amount(pipe, name)
                else:
                    total += amount(egress, name)
            self.counts[index] = (self.counts[index] + total) & COUNTER_MASK
