# ==============================================================================
# packet.py : aggregation header, field codes and beat framing
# ==============================================================================

from dataclasses import dataclass, field, replace
from enum import IntEnum

from .crc import crc32c

# ------------------------------------------------------------------------------
# Field codes
# ------------------------------------------------------------------------------

HEADER_BYTES   = 32
CRC_OFFSET     = 28
BEAT_BYTES     = 128
GROUPS         = 1024
SLOTS          = 512
PORTS          = 64
WINDOW         = 8
OUTSTANDING    = 4
MAX_ELEMENTS   = 1024
SEQUENCE_RANGE = 1 << 16
SERIAL_HALF    = 1 << 15


class Opcode(IntEnum):
    CONTRIBUTION = 1
    RESULT       = 2
    RETX_REQUEST = 3
    ABORT        = 4
    NACK         = 5


class DType(IntEnum):
    FP32  = 0
    BF16  = 1
    FP16  = 2
    E4M3  = 3
    E5M2  = 4
    INT32 = 5


class Operator(IntEnum):
    SUM = 0
    MIN = 1
    MAX = 2


class Direction(IntEnum):
    UP   = 0
    DOWN = 1


class NackReason(IntEnum):
    NONE    = 0
    NO_SLOT = 1
    WINDOW  = 2
    STALE   = 3


class Flag(IntEnum):
    SATURATED = 1
    INEXACT   = 2
    OVERFLOW  = 4
    INVALID   = 8


class FaultKind(IntEnum):
    HDR_CRC         = 1
    HDR_LENGTH      = 2
    HDR_OPCODE      = 3
    HDR_TYPE        = 4
    HDR_OPERATOR    = 5
    HDR_COUNT       = 6
    HDR_MEMBERSHIP  = 7
    COUNT_MISMATCH  = 8
    STALE           = 9
    TRUNCATED       = 10
    POISON          = 11
    ABORT_RECEIVED  = 12
    ABORT_TIMEOUT   = 13
    POISONED_RETAIN = 14


class Counter(IntEnum):
    ECC_CORRECTED     = 0
    ECC_UNCORRECTABLE = 1
    STALE_BEATS       = 2
    HDR_CRC           = 3
    HDR_LENGTH        = 4
    HDR_OPCODE        = 5
    HDR_TYPE          = 6
    HDR_OPERATOR      = 7
    HDR_COUNT         = 8
    HDR_MEMBERSHIP    = 9
    COUNT_MISMATCH    = 10
    TRUNCATED         = 11
    OVERLENGTH        = 12
    NACK_NO_SLOT      = 13
    NACK_WINDOW       = 14
    NACK_STALE        = 15
    DUPLICATES        = 16
    CTRL_DROPPED      = 17
    UNEXPECTED        = 18
    REPLAYS           = 19
    ABORTS            = 20
    RETX_REQUESTS     = 21
    RESENDS           = 22
    SEND_DROPPED      = 23
    DISCARDS          = 24


COUNTERS = len(Counter)

# Counters of header faults, by fault kind
FAULT_COUNTER = {
    FaultKind.HDR_CRC:        Counter.HDR_CRC,
    FaultKind.HDR_LENGTH:     Counter.HDR_LENGTH,
    FaultKind.HDR_OPCODE:     Counter.HDR_OPCODE,
    FaultKind.HDR_TYPE:       Counter.HDR_TYPE,
    FaultKind.HDR_OPERATOR:   Counter.HDR_OPERATOR,
    FaultKind.HDR_COUNT:      Counter.HDR_COUNT,
    FaultKind.HDR_MEMBERSHIP: Counter.HDR_MEMBERSHIP,
    FaultKind.COUNT_MISMATCH: Counter.COUNT_MISMATCH,
}


class Command(IntEnum):
    CREATE  = 1
    DESTROY = 2
    QUERY   = 3


class CommandStatus(IntEnum):
    OK         = 0
    EXISTS     = 1
    CLOSING    = 2
    NO_QUOTA   = 3
    NOT_FOUND  = 4
    BAD_CONFIG = 5


class GroupState(IntEnum):
    FREE    = 0
    ACTIVE  = 1
    CLOSING = 2


DATA_OPCODES = (Opcode.CONTRIBUTION, Opcode.RESULT)

# ------------------------------------------------------------------------------
# Register map
# ------------------------------------------------------------------------------


class Reg(IntEnum):
    ID              = 0x000
    CONFIG          = 0x004
    STATUS          = 0x008
    TIMEOUT         = 0x010
    RETRIES         = 0x014
    RETENTION       = 0x018
    IRQ_STATUS      = 0x020
    IRQ_ENABLE      = 0x024
    GRP_ID          = 0x100
    GRP_CHILDREN_LO = 0x104
    GRP_CHILDREN_HI = 0x108
    GRP_CONFIG      = 0x10C
    GRP_QUOTA       = 0x110
    GRP_CMD         = 0x114
    GRP_STATUS      = 0x118
    GRP_BASE        = 0x11C
    FAULT_HEAD0     = 0x200
    FAULT_HEAD1     = 0x204
    FAULT_HEAD2     = 0x208
    FAULT_POP       = 0x20C
    FAULT_LEVEL     = 0x210
    FAULT_OVERFLOW  = 0x214
    COUNTER_BASE    = 0x300


REG_RESET = {
    Reg.ID:              0x494E5201,
    Reg.CONFIG:          0x04000200,
    Reg.STATUS:          0,
    Reg.TIMEOUT:         4096,
    Reg.RETRIES:         3,
    Reg.RETENTION:       16384,
    Reg.IRQ_STATUS:      0,
    Reg.IRQ_ENABLE:      0,
    Reg.GRP_ID:          0,
    Reg.GRP_CHILDREN_LO: 0,
    Reg.GRP_CHILDREN_HI: 0,
    Reg.GRP_CONFIG:      0,
    Reg.GRP_QUOTA:       0,
    Reg.GRP_STATUS:      0,
    Reg.GRP_BASE:        0,
    Reg.FAULT_HEAD0:     0,
    Reg.FAULT_HEAD1:     0,
    Reg.FAULT_HEAD2:     0,
    Reg.FAULT_LEVEL:     0,
    Reg.FAULT_OVERFLOW:  0,
}

TIMER_MINIMUM      = 1024
SLOT_VISIT_PERIOD  = 512
GROUP_VISIT_PERIOD = 1024
FAULT_QUEUE_DEPTH  = 64


def counter_address(index: int) -> int:
    return Reg.COUNTER_BASE + 4 * index


def group_config_word(parent_port, rank, root, dtype, operator) -> int:
    return ((parent_port & 0x3F)
            | (rank & 0x3F) << 8
            | int(bool(root)) << 16
            | (int(dtype) & 0x7) << 20
            | (int(operator) & 0x3) << 24)


def group_status_fields(word: int):
    busy = word & 1
    status = (word >> 4) & 0xF
    state = (word >> 8) & 0x3
    return busy, status, state


# ------------------------------------------------------------------------------
# Header
# ------------------------------------------------------------------------------


@dataclass
class Header:
    opcode: int = Opcode.CONTRIBUTION
    dtype: int = DType.FP32
    operator: int = Operator.SUM
    direction: int = Direction.UP
    group: int = 0
    seq: int = 0
    rank: int = 0
    flags: int = 0
    count: int = 0
    nack_reason: int = NackReason.NONE
    reserved: bytes = bytes(17)
    reserved_bits: int = 0
    crc: int | None = None

    def fields_bytes(self) -> bytes:
        out = bytearray(CRC_OFFSET)
        out[0] = self.opcode & 0xFF
        out[1] = ((self.dtype & 0x7)
                  | (self.reserved_bits & 0x1) << 3
                  | (self.operator & 0x3) << 4
                  | (self.direction & 0x1) << 6
                  | (self.reserved_bits >> 1 & 0x1) << 7)
        out[2:4] = (self.group & 0xFFFF).to_bytes(2, "little")
        out[4:6] = (self.seq & 0xFFFF).to_bytes(2, "little")
        out[6] = self.rank & 0xFF
        out[7] = (self.flags & 0xF) | (self.reserved_bits >> 2 & 0xF) << 4
        out[8:10] = (self.count & 0xFFFF).to_bytes(2, "little")
        out[10] = self.nack_reason & 0xFF
        out[11:28] = self.reserved
        return bytes(out)

    def encode(self) -> bytes:
        body = self.fields_bytes()
        crc = crc32c(body) if self.crc is None else self.crc
        return body + crc.to_bytes(4, "little")

    @classmethod
    def decode(cls, raw: bytes) -> "Header":
        assert len(raw) >= HEADER_BYTES
        header = cls(
            opcode=raw[0],
            dtype=raw[1] & 0x7,
            operator=raw[1] >> 4 & 0x3,
            direction=raw[1] >> 6 & 0x1,
            group=int.from_bytes(raw[2:4], "little"),
            seq=int.from_bytes(raw[4:6], "little"),
            rank=raw[6],
            flags=raw[7] & 0xF,
            count=int.from_bytes(raw[8:10], "little"),
            nack_reason=raw[10],
            reserved=bytes(raw[11:28]),
            reserved_bits=(raw[1] >> 3 & 1) | (raw[1] >> 7 & 1) << 1 | (raw[7] >> 4) << 2,
            crc=int.from_bytes(raw[28:32], "little"),
        )
        return header

    def crc_ok(self) -> bool:
        return self.crc == crc32c(self.fields_bytes())

    def with_fields(self, **changes) -> "Header":
        return replace(self, **changes)

    def describe(self) -> str:
        try:
            opcode = Opcode(self.opcode).name
        except ValueError:
            opcode = f"opcode{self.opcode}"
        direction = "down" if self.direction else "up"
        return (f"{opcode} {direction} group {self.group} seq {self.seq} rank {self.rank} "
                f"type {self.dtype} op {self.operator} count {self.count} "
                f"flags {self.flags:#x} reason {self.nack_reason}")


# ------------------------------------------------------------------------------
# Beat framing
# ------------------------------------------------------------------------------

FULL_KEEP = (1 << BEAT_BYTES) - 1


def contiguous_keep(length: int) -> int:
    return (1 << length) - 1


def keep_is_contiguous(keep: int) -> bool:
    return keep != 0 and (keep & (keep + 1)) == 0


@dataclass
class Beat:
    data: bytes
    keep: int
    last: bool


@dataclass
class Frame:
    """One packet as a list of stream beats."""

    beats: list = field(default_factory=list)

    @classmethod
    def from_bytes(cls, raw: bytes) -> "Frame":
        beats = []
        for offset in range(0, max(len(raw), 1), BEAT_BYTES):
            chunk = raw[offset:offset + BEAT_BYTES]
            last = offset + BEAT_BYTES >= len(raw)
            beats.append(Beat(chunk.ljust(BEAT_BYTES, b"\0"), contiguous_keep(len(chunk)), last))
        return cls(beats)

    def kept_bytes(self) -> bytes:
        out = bytearray()
        for beat in self.beats:
            if keep_is_contiguous(beat.keep):
                out += beat.data[:beat.keep.bit_length()]
                continue
            for index in range(BEAT_BYTES):
                if beat.keep >> index & 1:
                    out.append(beat.data[index])
        return bytes(out)

    def length_ok(self) -> bool:
        return self.first_beat_ok() and self.late_error() is None

    def first_beat_ok(self) -> bool:
        """Framing checks that the first beat alone can fail."""
        if not self.beats:
            return False
        first = self.beats[0]
        if bin(first.keep).count("1") < HEADER_BYTES:
            return False
        if len(self.beats) == 1:
            return keep_is_contiguous(first.keep)
        return first.keep == FULL_KEEP

    def late_error(self):
        """Index of the first later beat with a framing error, or None."""
        for index in range(1, len(self.beats)):
            beat = self.beats[index]
            last = index == len(self.beats) - 1
            if (not last and beat.keep != FULL_KEEP) or (last and not keep_is_contiguous(beat.keep)):
                return index
        return None

    def cut(self, index: int) -> "Frame":
        """The beats before index."""
        return Frame(self.beats[:index])

    def header_bytes(self) -> bytes:
        return self.beats[0].data[:HEADER_BYTES]

    def __len__(self):
        return sum(bin(beat.keep).count("1") for beat in self.beats)


@dataclass
class EgressPacket:
    """One packet seen on an egress port."""

    port: int
    beats: list
    tuser: int
    discard: bool
    start_cycle: int
    end_cycle: int
    errors: list = field(default_factory=list)

    def __post_init__(self):
        self.raw = Frame(self.beats).kept_bytes()
        self.header = Header.decode(self.raw.ljust(HEADER_BYTES, b"\0"))
        self.multicast = bool(self.tuser >> 64 & 1)
        self.destination = self.tuser & ((1 << 64) - 1)

    @property
    def payload(self) -> bytes:
        return self.raw[HEADER_BYTES:]

    def destinations(self) -> frozenset:
        if self.multicast:
            return frozenset(port for port in range(PORTS) if self.destination >> port & 1)
        return frozenset([self.destination & 0x3F])

    def describe(self) -> str:
        where = f"bitmap {self.destination:#018x}" if self.multicast else f"port {self.destination}"
        return (f"{self.header.describe()} to {where} on egress {self.port} "
                f"({len(self.raw)} bytes, discard {int(self.discard)}, cycle {self.start_cycle})")


def build_frame(header: Header, payload: bytes = b"") -> Frame:
    return Frame.from_bytes(header.encode() + payload)
