# ==============================================================================
# egress_model.py : expected egress packets, send-dones and port encodings
# ==============================================================================

from dataclasses import dataclass, field

import numpy as np

from model.numeric import ELEMENT_BYTES, NARROW, narrow
from model.packet import DType

# ==============================================================================
# Sizes and encodings
# ==============================================================================

PORTS = 4
BANKS = 4
LANES = 32
BEATS_PER_SLOT = 32
BEAT_BYTES = 128
HEADER_BYTES = 32
SEND_CONTEXTS = 8
PENDING_RETRIES = 64
CTRL_QUEUE_DEPTH = 16
SEND_DONE_DEPTH = 16
EVENT_FLIGHT = 6

OPC_CONTRIBUTION = 1
OPC_RESULT = 2
OPC_RETX_REQUEST = 3
OPC_ABORT = 4
OPC_NACK = 5

DT_FP32 = 0
DT_BF16 = 1
DT_FP16 = 2
DT_E4M3 = 3
DT_E5M2 = 4
DT_INT32 = 5

SEND_UP_PARTIAL = 0
SEND_ROOT_MCAST = 1
SEND_RESULT_MCAST = 2
SEND_REPLAY = 3
SEND_RESEND = 4

KIND_NAMES = {
    SEND_UP_PARTIAL: "partial",
    SEND_ROOT_MCAST: "root multicast",
    SEND_RESULT_MCAST: "result multicast",
    SEND_REPLAY: "replay",
    SEND_RESEND: "resend",
}
RETRY_KINDS = (SEND_REPLAY, SEND_RESEND)

TUSER_MCAST_BIT = 64
TUSER_DISCARD_BIT = 65


# ==============================================================================
# CRC-32C
# ==============================================================================

def crc32c(data):
    """CRC-32C, reflected polynomial 0x82F63B78, bit by bit from the definition."""
    crc = 0xFFFFFFFF
    for byte in data:
        for bit in range(8):
            feedback = (crc ^ (byte >> bit)) & 1
            crc >>= 1
            if feedback:
                crc ^= 0x82F63B78
    return crc ^ 0xFFFFFFFF


# ==============================================================================
# Packed structures, most significant field first
# ==============================================================================

SEND_REQ_FIELDS = [
    ("kind", 3), ("slot", 9), ("gen", 4), ("group", 10), ("seq", 16), ("dtype", 3),
    ("op", 2), ("elem_count", 11), ("rank", 6), ("multicast", 1), ("dest", 64), ("flags", 4),
]
CTRL_FIELDS = [
    ("opcode", 8), ("down", 1), ("group", 10), ("seq", 16), ("dtype", 3), ("op", 2),
    ("elem_count", 11), ("rank", 6), ("nack_reason", 8), ("flags", 4), ("multicast", 1),
    ("dest", 64),
]
DONE_FIELDS = [
    ("kind", 3), ("slot", 9), ("gen", 4), ("group", 10), ("seq", 16), ("sent", 1),
    ("poisoned", 1), ("flags", 4),
]
FINAL_FIELDS = [("slot", 9), ("gen", 4), ("beat", 5), ("poison", 1), ("flags", 4), ("data", 1024)]
RDREQ_FIELDS = [("slot", 9), ("beat", 5), ("tag", 3)]
RDRSP_FIELDS = [
    ("tag", 3), ("beat", 5), ("final", 1), ("stored", 1), ("poison", 1), ("flags", 4),
    ("data", 1024),
]


def width(fields):
    return sum(bits for _, bits in fields)


def pack(fields, values):
    word = 0
    for name, bits in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << bits), f"{name}={value} does not fit {bits} bits"
        word = (word << bits) | value
    return word


def unpack(fields, word):
    values = {}
    for name, bits in reversed(fields):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


def pack_array(fields, elements):
    """Packed array [N-1:0] of structures, element 0 in the low bits."""
    element_width = width(fields)
    word = 0
    for index, element in enumerate(elements):
        word |= pack(fields, element) << (index * element_width)
    return word


def unpack_array(fields, word, count):
    element_width = width(fields)
    mask = (1 << element_width) - 1
    return [unpack(fields, (word >> (index * element_width)) & mask) for index in range(count)]


def lanes_to_int(words):
    value = 0
    for lane, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << (32 * lane)
    return value


def bank_of(slot, beat):
    return (slot + beat) % BANKS


def beats_of(elements):
    return (elements + LANES - 1) // LANES


# ==============================================================================
# Requests
# ==============================================================================

@dataclass
class SendRequest:
    kind: int
    slot: int
    gen: int
    group: int
    seq: int
    dtype: int
    op: int
    elem_count: int
    rank: int
    multicast: int
    dest: int
    flags: int = 0

    def fields(self):
        return {name: getattr(self, name) for name, _ in SEND_REQ_FIELDS}

    def key(self):
        return (self.group, self.seq)


@dataclass
class CtrlPacket:
    opcode: int
    down: int
    group: int
    seq: int
    dtype: int
    op: int
    rank: int
    nack_reason: int = 0
    flags: int = 0
    multicast: int = 0
    dest: int = 0
    elem_count: int = 0

    def fields(self):
        return {name: getattr(self, name) for name, _ in CTRL_FIELDS}

    def key(self):
        return (self.group, self.seq)


@dataclass
class SlotImage:
    """Final contents of one slot as the bank holds them."""

    gen: int
    words: list
    # Flags of the final-beat events and read-back responses, as the bank
    # gives them: the merge flags below, ORed with the narrowing flags
    flags: list
    poison: list
    final_cycle: list = field(default_factory=lambda: [None] * BEATS_PER_SLOT)
    # Words left final by the upward partial at a node that is not the root.
    # The words above replace them as the RESULT is stored.
    partial: list = None
    # Beats of a resend's slot that read back as the parent's stored RESULT
    stored: list = None
    # Data of the final-beat events when they differ from the read-back
    event_words: list = None
    merge_flags: list = None


def bank_flags(request, image):
    """Flags of each beat as the bank reports them for the request's operation.

    A word's flags are its merge flags ORed with the flags of narrowing its
    lanes inside the element count to the group's type. Words stored from a
    RESULT raise none.
    """
    dtype = DType(request.dtype)
    flags = []
    for beat in range(BEATS_PER_SLOT):
        stored = image.partial is not None or bool(image.stored and image.stored[beat])
        if stored:
            flags.append(0)
            continue
        value = image.merge_flags[beat]
        lanes = min(LANES, request.elem_count - beat * LANES)
        if dtype in NARROW and lanes > 0:
            words = np.array(image.words[beat][:lanes], dtype=np.uint32).view(np.float32)
            value |= narrow(words, dtype)[1]
        flags.append(value)
    return flags


# ==============================================================================
# Expected packets
# ==============================================================================

def header(opcode, dtype, op, down, group, seq, rank, flags, elem_count, nack_reason=0):
    body = bytearray(HEADER_BYTES)
    body[0] = opcode
    body[1] = (dtype & 7) | ((op & 3) << 4) | ((down & 1) << 6)
    body[2:4] = group.to_bytes(2, "little")
    body[4:6] = seq.to_bytes(2, "little")
    body[6] = rank
    body[7] = flags & 0xF
    body[8:10] = elem_count.to_bytes(2, "little")
    body[10] = nack_reason
    body[28:32] = crc32c(bytes(body[:28])).to_bytes(4, "little")
    return bytes(body)


def tuser_of(multicast, dest):
    destination = dest if multicast else (dest & 0x3F)
    return destination | (multicast << TUSER_MCAST_BIT)


@dataclass
class ExpectedPacket:
    key: tuple
    beats: list      # (bytes, keep mask, last)
    tuser: int
    discard: int
    label: str


def split_beats(packet_bytes):
    beats = []
    for start in range(0, len(packet_bytes), BEAT_BYTES):
        chunk = packet_bytes[start:start + BEAT_BYTES]
        keep = (1 << len(chunk)) - 1
        beats.append((chunk, keep, start + BEAT_BYTES >= len(packet_bytes)))
    return beats


def wire_payload(request, image):
    """Payload bytes and the flags raised by narrowing them."""
    upward = request.kind in (SEND_UP_PARTIAL, SEND_RESEND)
    words = [image.words[element // LANES][element % LANES] for element in range(request.elem_count)]
    dtype = DType(request.dtype)
    if upward or dtype not in NARROW:
        return b"".join(word.to_bytes(4, "little") for word in words), 0
    values = np.array(words, dtype=np.uint32).view(np.float32)
    bits, flags = narrow(values, dtype)
    size = ELEMENT_BYTES[dtype]
    return b"".join(int(value).to_bytes(size, "little") for value in bits), flags


def data_packet(request, image):
    upward = request.kind in (SEND_UP_PARTIAL, SEND_RESEND)
    count = request.elem_count
    used = beats_of(count)
    payload, _ = wire_payload(request, image)
    if request.kind == SEND_ROOT_MCAST:
        header_flags = 0
        for beat in range(used):
            header_flags |= image.flags[beat]
    elif request.kind in (SEND_RESULT_MCAST, SEND_REPLAY):
        header_flags = request.flags
    else:
        header_flags = 0
    if upward:
        wire_type = DT_INT32 if request.dtype == DT_INT32 else DT_FP32
    else:
        wire_type = request.dtype
    head = header(
        OPC_CONTRIBUTION if upward else OPC_RESULT, wire_type, request.op, 0 if upward else 1,
        request.group, request.seq, request.rank, header_flags, count,
    )
    discard = int(any(image.poison[beat] for beat in range(used)))
    if request.kind == SEND_RESEND and image.stored:
        discard |= int(any(image.stored[beat] for beat in range(used)))
    return ExpectedPacket(
        key=request.key(),
        beats=split_beats(head + payload),
        tuser=tuser_of(request.multicast, request.dest),
        discard=discard,
        label=KIND_NAMES[request.kind],
    )


def ctrl_packet(ctrl):
    head = header(
        ctrl.opcode, ctrl.dtype, ctrl.op, ctrl.down, ctrl.group, ctrl.seq, ctrl.rank, ctrl.flags,
        ctrl.elem_count, ctrl.nack_reason,
    )
    return ExpectedPacket(
        key=ctrl.key(),
        beats=split_beats(head),
        tuser=tuser_of(ctrl.multicast, ctrl.dest),
        discard=0,
        label="control",
    )


def expected_done(request, image, sent):
    used = beats_of(request.elem_count)
    flags = 0
    poisoned = 0
    if sent:
        for beat in range(used):
            flags |= image.flags[beat]
            poisoned |= image.poison[beat]
    return {
        "kind": request.kind, "slot": request.slot, "gen": request.gen, "group": request.group,
        "seq": request.seq, "sent": int(sent), "poisoned": poisoned, "flags": flags,
    }
