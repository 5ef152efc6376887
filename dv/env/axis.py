# ==============================================================================
# axis.py : AXI4-Stream ingress source and egress sink
# ==============================================================================

from collections import deque

from model import BEAT_BYTES, Beat, EgressPacket, Frame

DISCARD_BIT    = 65
TUSER_CONSTANT = (1 << DISCARD_BIT) - 1


class Pattern:
    """Random on/off pattern, on in each cycle with the given probability."""

    def __init__(self, rng, on_probability: float = 1.0):
        self.rng = rng
        self.on_probability = on_probability

    def __call__(self) -> bool:
        if self.on_probability >= 1.0:
            return True
        return self.rng.random() < self.on_probability


class Transfer:
    """A frame queued on an ingress, with its acceptance times."""

    def __init__(self, frame: Frame, on_start=None, on_end=None, hold_first=False):
        self.frame = frame
        self.on_start = on_start
        self.on_end = on_end
        self.start_cycle = None
        self.end_cycle = None
        self.words = [(int.from_bytes(beat.data, "little"), beat.keep, int(beat.last))
                      for beat in frame.beats]
        self.next_beat = 0
        self.hold_first = hold_first
        self.payload_bytes = max(0, len(frame) - 32)
        self.accept_cycles = []

    @property
    def done(self) -> bool:
        return self.end_cycle is not None


# ------------------------------------------------------------------------------
# Ingress source
# ------------------------------------------------------------------------------


class IngressSource:
    def __init__(self, dut, index: int, rng):
        self.index = index
        self.valid = getattr(dut, f"i_rx{index}_tvalid")
        self.ready = getattr(dut, f"o_rx{index}_tready")
        self.data = getattr(dut, f"i_rx{index}_tdata")
        self.keep = getattr(dut, f"i_rx{index}_tkeep")
        self.last = getattr(dut, f"i_rx{index}_tlast")
        self.gaps = Pattern(rng, 1.0)
        self.queue = deque()
        self.current = None
        self.driving = False
        self.valid_driven = 0
        self.accepted_beats = 0
        self.accepted_payload_bytes = 0
        self.idle()

    def idle(self):
        self.valid.value = 0
        self.data.value = 0
        self.keep.value = 0
        self.last.value = 0
        self.valid_driven = 0
        self.driving = False

    def flush(self):
        self.queue.clear()
        self.current = None
        self.idle()

    def send(self, transfer: Transfer):
        self.queue.append(transfer)

    @property
    def busy(self) -> bool:
        return self.current is not None or bool(self.queue)

    def sample(self, cycle: int):
        """Look at the handshake of the cycle that just ended."""
        if not self.driving or not int(self.ready.value):
            return None
        transfer = self.current
        beat = transfer.next_beat
        self.accepted_beats += 1
        transfer.accept_cycles.append(cycle)
        transfer.next_beat += 1
        if beat == 0:
            transfer.start_cycle = cycle
            if transfer.on_start is not None:
                transfer.on_start(transfer, cycle)
        if transfer.next_beat == len(transfer.words):
            transfer.end_cycle = cycle
            self.accepted_payload_bytes += transfer.payload_bytes
            self.current = None
            if transfer.on_end is not None:
                transfer.on_end(transfer, cycle)
        self.driving = False
        return transfer

    def drive(self):
        """Choose what to present in the next cycle."""
        if self.driving:
            return
        if self.current is None:
            if not self.queue or self.queue[0].hold_first:
                self.set_valid(0)
                return
            self.current = self.queue.popleft()
        if self.gaps():
            # The wide payload is written once per beat, never in idle cycles
            word, keep, last = self.current.words[self.current.next_beat]
            self.data.value = word
            self.keep.value = keep
            self.last.value = last
            self.set_valid(1)
            self.driving = True
        else:
            self.set_valid(0)

    def set_valid(self, value: int):
        if value != self.valid_driven:
            self.valid.value = value
            self.valid_driven = value


# ------------------------------------------------------------------------------
# Egress sink
# ------------------------------------------------------------------------------


class EgressSink:
    def __init__(self, dut, index: int, rng, on_packet):
        self.index = index
        self.valid = getattr(dut, f"o_tx{index}_tvalid")
        self.ready = getattr(dut, f"i_tx{index}_tready")
        self.data = getattr(dut, f"o_tx{index}_tdata")
        self.keep = getattr(dut, f"o_tx{index}_tkeep")
        self.last = getattr(dut, f"o_tx{index}_tlast")
        self.user = getattr(dut, f"o_tx{index}_tuser")
        self.backpressure = Pattern(rng, 1.0)
        self.on_packet = on_packet
        self.ready_driven = 0
        self.beats = []
        self.tuser = None
        self.start_cycle = None
        self.errors = []
        self.held = None
        self.protocol_errors = []
        self.ready.value = 0

    def flush(self):
        self.beats = []
        self.tuser = None
        self.errors = []
        self.held = None

    def sample(self, cycle: int):
        if not int(self.valid.value):
            if self.held is not None:
                self.protocol_errors.append(f"egress {self.index}: TVALID dropped without "
                                            f"a handshake at cycle {cycle}")
            self.held = None
            return None

        # Stalled beats are compared as bit strings, and only an accepted beat
        # is converted to integers
        values = (self.data.value, self.keep.value, self.last.value, self.user.value)
        if self.held is not None or not self.ready_driven:
            word = tuple(str(value) for value in values)
            if self.held is not None and self.held != word:
                self.protocol_errors.append(f"egress {self.index}: beat changed while stalled "
                                            f"at cycle {cycle}")
            if not self.ready_driven:
                self.held = word
                return None
        self.held = None
        data = values[0].to_unsigned()
        keep = values[1].to_unsigned()
        last = int(values[2])
        user = values[3].to_unsigned()
        if not self.beats:
            self.start_cycle = cycle
            self.tuser = user
            self.errors = []
        elif (user & TUSER_CONSTANT) != (self.tuser & TUSER_CONSTANT):
            self.errors.append(f"TUSER changed within the packet at cycle {cycle}")
        self.beats.append(Beat(data.to_bytes(BEAT_BYTES, "little"), keep, bool(last)))
        if not last:
            return None
        packet = EgressPacket(port=self.index, beats=self.beats, tuser=self.tuser & TUSER_CONSTANT,
                              discard=bool(user >> DISCARD_BIT & 1), start_cycle=self.start_cycle,
                              end_cycle=cycle, errors=self.errors)
        if not Frame(self.beats).length_ok():
            packet.errors.append("TKEEP not full on a middle beat or not contiguous on the last")
        self.beats = []
        self.on_packet(packet)
        return packet

    def drive(self):
        ready = 1 if self.backpressure.on_probability >= 1.0 else int(self.backpressure())
        if ready != self.ready_driven:
            self.ready.value = ready
            self.ready_driven = ready
