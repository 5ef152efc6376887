# ==============================================================================
# coverage.py : test plan cover points of the top-level bench
# ==============================================================================

import logging
import os
import re

import cocotb
from cocotb.triggers import Event
from cocotb_coverage import coverage

from model import (BEAT_BYTES, COUNTERS, ELEMENT_BYTES, HEADER_BYTES, SEQUENCE_RANGE, WINDOW,
                   Counter, Direction, DType, FaultKind, Header, NackReason, Opcode, Operator,
                   Reg, State)

ROOT_NAME    = "inr"
OUTPUT_ENV   = "INR_COVER_POINTS"
EGRESS_PORTS = 4
BANKS        = 4
LANES        = 32

# Cycles between two beats of one word, up to the twelve stages from the
# bank's compare stage to its write stage
COLLISION_AGES = range(0, 13)

# Retry budget of the track entry, which RETRIES is limited to
RETRY_BUDGET = 3

# Code words of an accumulator word, sixteen lane pairs and the metadata
PAIR_BITS = 72
PAIRS     = 16
META_LSB  = PAIRS * PAIR_BITS

ENTRY_STATES = [State.IDLE, State.COLLECT, State.UPWAIT, State.RETAIN, State.ABORTED,
                State.RELEASED]

SEND_KINDS = {
    "partial":          "upward_partial",
    "resend":           "upward_resend",
    "root_multicast":   "root_multicast",
    "result_multicast": "result_multicast",
    "replay":           "replay",
    "retx":             "retransmit_request",
    "abort_down":       "abort",
    "abort_up":         "abort",
    "abort_child":      "abort",
}

WINDOW_EDGES = {
    0:                       "distance_0",
    WINDOW - 1:              "distance_7",
    WINDOW:                  "distance_8",
    SEQUENCE_RANGE // 2 - 1: "distance_32767",
    SEQUENCE_RANGE // 2:     "distance_32768",
    SEQUENCE_RANGE - 1:      "distance_65535",
}


# ==============================================================================
# Bins
# ==============================================================================


def _names(enum, skip=()):
    return [member.name for member in enum if member not in skip]


def _name(enum, value):
    """Name of a field code, or None for a code outside the enumeration."""
    try:
        return enum(value).name
    except ValueError:
        return None


POINTS = {
    "opcode_state": [f"{opcode}.{state.name}.{direction}"
                     for opcode in _names(Opcode)
                     for state in ENTRY_STATES
                     for direction in _names(Direction)],
    "nack_sent":     _names(NackReason, skip=[NackReason.NONE]),
    "nack_received": _names(NackReason, skip=[NackReason.NONE]),
    "fault_kind":    _names(FaultKind),
    "counter":       [Counter(index).name for index in range(COUNTERS)],
    "type_operator": [f"{dtype}.{operator}" for dtype in _names(DType) for operator in _names(Operator)],
    "collision_age": [str(age) for age in COLLISION_AGES],
    "retries_used":  [str(count) for count in range(RETRY_BUDGET + 1)],
    "window":        list(WINDOW_EDGES.values()) + ["window_across_zero", "base_wraps",
                                                    "created_with_base"],
    "send_kind":     [f"{kind}.port{port}" for kind in dict.fromkeys(SEND_KINDS.values())
                      for port in range(EGRESS_PORTS)],
    "backpressure":  [f"port{port}" for port in range(EGRESS_PORTS)],
    "command":       ["create_under_traffic", "destroy_under_traffic"],
    "memory_error":  [f"bank{bank}.{field}.{weight}" for bank in range(BANKS)
                      for field in ("data", "metadata") for weight in ("single", "double")],
    "reset":         ["ingress_busy", "egress_busy", "operations_open"],
}


def _sampler(name, bins):
    @coverage.CoverPoint(f"{ROOT_NAME}.{name}", vname="label", bins=bins)
    def sample(label):
        pass
    return sample


# ==============================================================================
# Sampling
# ==============================================================================


class Idle:
    """Stands in for the cover points when no output file is asked for."""

    def __getattr__(self, name):
        return lambda *arguments: None


class CoverPoints:
    def __init__(self, inr, output):
        self.inr = inr
        self.output = output
        self.sample = {name: _sampler(name, bins) for name, bins in POINTS.items()}
        self.retries_seen = set()
        self.bases = {}
        self.beats = {}
        self.stalled = [False] * EGRESS_PORTS
        inr.model.listeners.insert(0, self._expected)
        inr.cycle_hooks.append(self._cycle)

    def hit(self, name, label):
        self.sample[name](label)

    # --------------------------------------------------------------------------
    # Ingress
    # --------------------------------------------------------------------------

    def ingress_before(self, frame):
        """The window entry as the model holds it before the packet."""
        header = Header.decode(frame.header_bytes())
        group = self.inr.model.groups.get(header.group)
        if group is None:
            return header, None, None, None, False
        entry = group.entry(header.seq)
        if entry is not None:
            self._retries(entry)
        state = self.inr.model.state_of(header.group, header.seq)
        return header, state, group.distance(header.seq), group.base, group.closed

    def ingress_after(self, before, outcome):
        header, state, distance, base, closed = before
        if outcome is None or outcome.action == "dropped" or distance is None:
            return
        opcode = Opcode(header.opcode).name
        direction = Direction(header.direction).name
        if isinstance(state, State) and not closed:
            self.hit("opcode_state", f"{opcode}.{state.name}.{direction}")
        if header.opcode == Opcode.NACK:
            self.hit("nack_received", _name(NackReason, header.nack_reason))
        if header.opcode == Opcode.CONTRIBUTION and outcome.action in ("accepted", "complete"):
            config = self.inr.config_of(header.group)
            self.hit("type_operator", f"{DType(config.dtype).name}.{Operator(config.operator).name}")

        # Window edges, and a base that has passed 65535
        if distance in WINDOW_EDGES:
            self.hit("window", WINDOW_EDGES[distance])
        if distance < WINDOW and header.seq < base:
            self.hit("window", "window_across_zero")
        self._base(header.group)

    def ingress_end(self, transfer):
        """Ages between beats of one word from different children."""
        outcome = transfer.outcome
        if outcome is None or outcome.action not in ("accepted", "complete"):
            return
        header = Header.decode(transfer.frame.header_bytes())
        size = ELEMENT_BYTES[DType(header.dtype)]
        length = len(transfer.frame)
        for beat in range((header.count + LANES - 1) // LANES):
            end = HEADER_BYTES + min(header.count, LANES * (beat + 1)) * size - 1
            if end >= length:
                break
            cycle = transfer.accept_cycles[end // BEAT_BYTES]
            key = (header.group, header.seq, beat)
            earlier = self.beats.setdefault(key, [])
            for other in earlier:
                if abs(cycle - other) in COLLISION_AGES:
                    self.hit("collision_age", str(abs(cycle - other)))
            earlier.append(cycle)

        # Words of operations long finished can no longer collide
        if len(self.beats) > 4096:
            horizon = self.inr.cycle - 1000
            self.beats = {key: cycles for key, cycles in self.beats.items() if max(cycles) > horizon}

    # --------------------------------------------------------------------------
    # Egress, through the packets that the model expects
    # --------------------------------------------------------------------------

    def _expected(self, expected):
        previous = expected.on_packet

        def seen(packet):
            if expected.kind in SEND_KINDS:
                self.hit("send_kind", f"{SEND_KINDS[expected.kind]}.port{packet.port}")
            elif expected.kind == "nack":
                self.hit("nack_sent", _name(NackReason, packet.header.nack_reason))
            if previous is not None:
                previous(packet)
        expected.on_packet = seen

    def _cycle(self, cycle):
        for port, sink in enumerate(self.inr.sinks):
            stalled = sink.held is not None
            if stalled and not self.stalled[port]:
                self.hit("backpressure", f"port{port}")
            self.stalled[port] = stalled

    # --------------------------------------------------------------------------
    # Registers, commands and resets
    # --------------------------------------------------------------------------

    def register_read(self, address, value):
        address = int(address)
        if address == Reg.FAULT_HEAD0 and value >> 31:
            self.hit("fault_kind", _name(FaultKind, value >> 24 & 0x1F))
        index = (address - Reg.COUNTER_BASE) // 4
        if address >= Reg.COUNTER_BASE and index < COUNTERS and value:
            self.hit("counter", Counter(index).name)

    def command(self, name, gid, base=0):
        group = self.inr.model.groups.get(gid)
        if group is not None:
            for entry in group.entries:
                self._retries(entry)
        if self._busy():
            self.hit("command", f"{name}_under_traffic")
        if name == "create" and base:
            self.hit("window", "created_with_base")

    def reset(self):
        if any(source.busy for source in self.inr.sources):
            self.hit("reset", "ingress_busy")
        if any(sink.beats or sink.held is not None for sink in self.inr.sinks):
            self.hit("reset", "egress_busy")
        if self._open_operations():
            self.hit("reset", "operations_open")
        self._all_retries()
        self.bases = {}
        self.beats = {}

    def _busy(self):
        return (any(source.busy for source in self.inr.sources)
                or bool(self.inr.scoreboard.outstanding) or self._open_operations())

    def _open_operations(self):
        return any(entry.state in (State.COLLECT, State.UPWAIT)
                   for group in self.inr.model.live_groups() for entry in group.entries)

    # --------------------------------------------------------------------------
    # Model state
    # --------------------------------------------------------------------------

    def _base(self, gid):
        group = self.inr.model.groups.get(gid)
        if group is None:
            return
        if group.base < self.bases.get(gid, 0):
            self.hit("window", "base_wraps")
        self.bases[gid] = group.base

    def _retries(self, entry):
        """Retries that an ended operation used, once per operation."""
        operation = entry.operation
        if operation is None or operation.outcome is None or id(operation) in self.retries_seen:
            return
        self.retries_seen.add(id(operation))
        if entry.retries_low <= RETRY_BUDGET:
            self.hit("retries_used", str(entry.retries_low))

    def _all_retries(self):
        for group in self.inr.model.groups.values():
            for entry in group.entries:
                self._retries(entry)
            self._base(group.gid)


# ==============================================================================
# Hooking up
# ==============================================================================

_active = []


def _write(output):
    for points in _active:
        points._all_retries()
    coverage.coverage_db.export_to_xml(filename=output)


async def _write_at_end(output):
    # cocotb cancels every task of a test when the test ends, passed or failed,
    # so this one wakes only then. A write error fails the test.
    try:
        await Event().wait()
    finally:
        try:
            _write(output)
        except Exception:
            logging.getLogger("cocotb.inr").exception("cover points not written to %s", output)
            raise


def _flip_wrapper(flip):
    """Sample each injection into an accumulator word by bank, code and weight."""

    def wrapped(ram, slot, beat, *bits):
        bank = re.search(r"g_bank\[(\d)\]", ram.ram._path)
        flipped = {}
        for bit in bits:
            code = "metadata" if bit >= META_LSB else f"pair{bit // PAIR_BITS}"
            flipped[code] = flipped.get(code, 0) + 1
        for code, count in flipped.items():
            weight = {1: "single", 2: "double"}.get(count)
            if bank and weight:
                field = "metadata" if code == "metadata" else "data"
                _active[-1].hit("memory_error", f"bank{bank.group(1)}.{field}.{weight}")
        return flip(ram, slot, beat, *bits)
    return wrapped


def attach(inr):
    """Cover points of one environment, or a stand-in that samples nothing.

    Sampling runs only when INR_COVER_POINTS names the output file, which is
    written again at the end of every test with all bins hit so far.
    """
    output = os.environ.get(OUTPUT_ENV)
    if not output:
        return Idle()

    from . import memory

    if not _active:
        memory.AccumulatorRam.flip = _flip_wrapper(memory.AccumulatorRam.flip)
    points = CoverPoints(inr, output)
    _active.append(points)
    cocotb.start_soon(_write_at_end(output), name="cover points")
    return points
