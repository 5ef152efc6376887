# ==============================================================================
# ingress_model.py : wire encoder and reference model of one ingress slice
# ==============================================================================

from dataclasses import dataclass, field

import ml_dtypes
import numpy as np

# ==============================================================================
# Wire encodings
# ==============================================================================

OPC_CONTRIBUTION = 1
OPC_RESULT = 2
OPC_RETX_REQUEST = 3
OPC_ABORT = 4
OPC_NACK = 5

FP32, BF16, FP16, E4M3, E5M2, INT32 = range(6)
GROUP_TYPES = (FP32, BF16, FP16, E4M3, E5M2, INT32)
ELEM_BYTES = {FP32: 4, BF16: 2, FP16: 2, E4M3: 1, E5M2: 1, INT32: 4}
NARROW_NUMPY = {
    BF16: (np.uint16, ml_dtypes.bfloat16, 7),
    FP16: (np.uint16, np.float16, 10),
    E4M3: (np.uint8, ml_dtypes.float8_e4m3fn, 3),
    E5M2: (np.uint8, ml_dtypes.float8_e5m2, 2),
}

OP_SUM, OP_MIN, OP_MAX = range(3)
DEC_DROP, DEC_MERGE, DEC_STORE = range(3)
SLOT_EVT_TRUNCATED = 1

FAULT_HDR_CRC = 1
FAULT_HDR_LENGTH = 2
FAULT_HDR_OPCODE = 3
FAULT_HDR_TYPE = 4
FAULT_HDR_OPERATOR = 5
FAULT_HDR_COUNT = 6
FAULT_HDR_MEMBERSHIP = 7

COUNTER_OF_FAULT = {
    FAULT_HDR_CRC: "crc",
    FAULT_HDR_LENGTH: "length",
    FAULT_HDR_OPCODE: "opcode",
    FAULT_HDR_TYPE: "dtype",
    FAULT_HDR_OPERATOR: "op",
    FAULT_HDR_COUNT: "count",
    FAULT_HDR_MEMBERSHIP: "membership",
}

BEAT_BYTES = 128
HDR_BYTES = 32
CRC_BYTES = 28
LANES = 32
MAX_ELEMENTS = 1024
GROUPS = 1024
RANKS = 64

# ==============================================================================
# Packed structures, fields listed from the most significant end
# ==============================================================================


class Packed:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def unpack(self, value):
        out = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            out[name] = (value >> shift) & ((1 << width) - 1)
        return out

    def pack(self, **values):
        value = 0
        for name, width in self.fields:
            value = (value << width) | (values.get(name, 0) & ((1 << width) - 1))
        return value


HDR_T = Packed(
    ("opcode", 8), ("down", 1), ("dtype", 3), ("op", 2), ("group", 10), ("seq", 16),
    ("rank", 6), ("flags", 4), ("elem_count", 11), ("nack_reason", 8))
DECISION_T = Packed(("action", 2), ("slot", 9), ("gen", 4), ("child_count", 7), ("dtype", 3))
FAULT_T = Packed(("kind", 5), ("group", 10), ("seq", 16), ("slot", 9), ("rank", 6))
SLOT_EVT_T = Packed(("kind", 2), ("slot", 9), ("gen", 4))
COUNT_T = Packed(
    ("crc", 1), ("length", 1), ("opcode", 1), ("dtype", 1), ("op", 1), ("count", 1),
    ("membership", 1), ("truncated", 1), ("overlength", 1))
BEAT_META_T = Packed(
    ("slot", 9), ("gen", 4), ("beat", 5), ("op", 2), ("is_int", 1), ("dtype", 3), ("store", 1),
    ("child_count", 7), ("poison", 1), ("strb", 1), ("stai", 5), ("endi", 5), ("last", 2))
BEAT_DATA_W = LANES * 32


def unpack_beat(value):
    meta = BEAT_META_T.unpack(value >> BEAT_DATA_W)
    data = value & ((1 << BEAT_DATA_W) - 1)
    meta["lanes"] = [(data >> (32 * lane)) & 0xFFFFFFFF for lane in range(LANES)]
    return meta


# ==============================================================================
# CRC-32C and the aggregation header
# ==============================================================================


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0x82F63B78 if crc & 1 else crc >> 1
    return crc ^ 0xFFFFFFFF


@dataclass
class Header:
    opcode: int = OPC_CONTRIBUTION
    dtype: int = FP32
    op: int = OP_SUM
    down: int = 0
    group: int = 0
    seq: int = 0
    rank: int = 0
    flags: int = 0
    elem_count: int = 0
    nack_reason: int = 0
    reserved: int = 0
    crc: int = None

    def encode(self):
        """Header bytes, little-endian fields, with a CRC unless one is forced."""
        reserved = self.reserved
        bits = (self.opcode & 0xFF)
        bits |= (self.dtype & 0x7) << 8
        bits |= (reserved & 0x1) << 11
        bits |= (self.op & 0x3) << 12
        bits |= (self.down & 0x1) << 14
        bits |= ((reserved >> 1) & 0x1) << 15
        bits |= (self.group & 0xFFFF) << 16
        bits |= (self.seq & 0xFFFF) << 32
        bits |= (self.rank & 0xFF) << 48
        bits |= (self.flags & 0xF) << 56
        bits |= ((reserved >> 2) & 0xF) << 60
        bits |= (self.elem_count & 0xFFFF) << 64
        bits |= (self.nack_reason & 0xFF) << 80
        bits |= ((reserved >> 6) & 0xFF) << 88
        bits |= ((reserved >> 14) & ((1 << 128) - 1)) << 96
        body = bits.to_bytes(CRC_BYTES, "little")
        crc = crc32c(body) if self.crc is None else self.crc
        return body + crc.to_bytes(4, "little")


def encode_elements(values, dtype):
    size = ELEM_BYTES[dtype]
    return b"".join((int(v) & ((1 << (8 * size)) - 1)).to_bytes(size, "little") for v in values)


def frame(data, keep_override=None):
    """Split packet bytes into beats of (data, keep, last)."""
    beats = []
    for start in range(0, max(len(data), 1), BEAT_BYTES):
        chunk = data[start:start + BEAT_BYTES]
        keep = (1 << len(chunk)) - 1
        beats.append([chunk.ljust(BEAT_BYTES, b"\0"), keep, False])
    beats[-1][2] = True
    for index, keep in (keep_override or {}).items():
        beats[index][1] = keep
    return [tuple(beat) for beat in beats]


# ==============================================================================
# Widening to FP32
# ==============================================================================


def widen(raw, dtype):
    """FP32 bit patterns of raw narrow elements (NaNs become quiet, payload kept)."""
    raw = np.asarray(raw, dtype=np.uint64)
    if dtype in (FP32, INT32):
        return raw.astype(np.uint32)
    storage, kind, frac_bits = NARROW_NUMPY[dtype]
    values = raw.astype(storage).view(kind).astype(np.float32)
    bits = values.view(np.uint32).copy()
    nan = np.isnan(values)
    if nan.any():
        total = 8 * np.dtype(storage).itemsize
        sign = ((raw >> (total - 1)) & 1).astype(np.uint32) << 31
        payload = (raw & ((1 << frac_bits) - 1)).astype(np.uint32) << (23 - frac_bits)
        bits[nan] = (sign | 0x7F800000 | 0x400000 | payload)[nan]
    return bits


# ==============================================================================
# One packet through the ingress
# ==============================================================================


@dataclass
class PacketResult:
    passed: bool
    header: dict = None
    fault: tuple = None
    late_fault: tuple = None
    late_fault_beat: int = None
    counts: dict = field(default_factory=dict)
    payload: bytes = b""
    elem_count: int = 0
    dtype: int = 0
    op: int = 0
    has_payload: bool = False


def contiguous(keep):
    return keep & (keep + 1) == 0


def model_packet(beats):
    """Checks, counters and received payload of one packet given as beats."""
    data0, keep0, last0 = beats[0]
    fields = int.from_bytes(data0[:HDR_BYTES], "little")
    opcode = fields & 0xFF
    dtype = (fields >> 8) & 0x7
    op = (fields >> 12) & 0x3
    down = (fields >> 14) & 1
    group = (fields >> 16) & 0xFFFF
    seq = (fields >> 32) & 0xFFFF
    rank = (fields >> 48) & 0xFF
    flags = (fields >> 56) & 0xF
    count = (fields >> 64) & 0xFFFF
    nack = (fields >> 80) & 0xFF
    crc = (fields >> 224) & 0xFFFFFFFF
    record = (group & 0x3FF, seq, 0, rank & 0x3F)

    payload_op = opcode in (OPC_CONTRIBUTION, OPC_RESULT)
    nbytes0 = bin(keep0).count("1")
    if not contiguous(keep0) or nbytes0 < HDR_BYTES or (not last0 and nbytes0 != BEAT_BYTES):
        kind = FAULT_HDR_LENGTH
    elif crc32c(data0[:CRC_BYTES]) != crc:
        kind = FAULT_HDR_CRC
    elif not 1 <= opcode <= 5:
        kind = FAULT_HDR_OPCODE
    elif group >= GROUPS or rank >= RANKS:
        kind = FAULT_HDR_MEMBERSHIP
    elif payload_op and dtype > INT32:
        kind = FAULT_HDR_TYPE
    elif payload_op and op == 3:
        kind = FAULT_HDR_OPERATOR
    elif payload_op and not 1 <= count <= MAX_ELEMENTS:
        kind = FAULT_HDR_COUNT
    else:
        kind = None

    if kind is not None:
        return PacketResult(passed=False, fault=(kind,) + record,
                            counts={COUNTER_OF_FAULT[kind]: 1})

    result = PacketResult(passed=True, has_payload=payload_op, dtype=dtype, op=op)
    result.header = dict(opcode=opcode, down=down, dtype=dtype, op=op, group=group & 0x3FF,
                         seq=seq, rank=rank & 0x3F, flags=flags, elem_count=count & 0x7FF,
                         nack_reason=nack)
    result.elem_count = count if payload_op else 0

    # Payload as received, cut at the first malformed beat
    received = bytearray(data0[HDR_BYTES:nbytes0])
    for index, (data, keep, last) in enumerate(beats[1:], start=1):
        nbytes = bin(keep).count("1")
        if not contiguous(keep) or (not last and nbytes != BEAT_BYTES):
            result.late_fault = (FAULT_HDR_LENGTH,) + record
            result.late_fault_beat = index
            result.counts["length"] = 1
            break
        received += data[:nbytes]

    need = result.elem_count * ELEM_BYTES[dtype] if payload_op else 0
    if len(received) > need:
        result.counts["overlength"] = 1
    if payload_op and len(received) < need:
        result.counts["truncated"] = 1
    result.payload = bytes(received[:need])
    return result


def expected_beats(result, decision):
    """Element beats and the truncation flag released for a decision."""
    action, slot, gen, child, group_type = decision
    if not result.has_payload or action == DEC_DROP:
        return [], False
    size = ELEM_BYTES[result.dtype]
    count = result.elem_count
    present = len(result.payload) // size
    raw = [int.from_bytes(result.payload[i * size:(i + 1) * size], "little")
           for i in range(present)]
    lanes = list(widen(raw, result.dtype)) if raw else []
    lanes = [int(value) for value in lanes] + [0] * (count - present)
    beats = []
    total = (count + LANES - 1) // LANES
    for index in range(total):
        first = index * LANES
        chunk = lanes[first:first + LANES]
        chunk += [0] * (LANES - len(chunk))
        final = index == total - 1
        beats.append(dict(
            slot=slot, gen=gen, beat=index, op=result.op, is_int=int(result.dtype == INT32),
            dtype=group_type, store=int(action == DEC_STORE), child_count=child,
            poison=int(min(first + LANES, count) > present), strb=1, stai=0,
            endi=(count - 1) % LANES if final else LANES - 1, last=3 if final else 0,
            lanes=chunk))
    return beats, present < count
