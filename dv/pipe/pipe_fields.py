# ==============================================================================
# pipe_fields.py : packed struct layouts at the pipeline ports
# ==============================================================================

# Layouts are listed from the most significant field down, as the packages
# declare them.


class Layout:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            if value < 0 or value >> width:
                raise ValueError(f"{name}={value} does not fit {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


HDR = Layout(("opcode", 8), ("down", 1), ("dtype", 3), ("op", 2), ("group", 10),
             ("seq", 16), ("rank", 6), ("flags", 4), ("elem_count", 11),
             ("nack_reason", 8))
DECISION = Layout(("action", 2), ("slot", 9), ("gen", 4), ("child_count", 7), ("dtype", 3))
SLOT_EVT = Layout(("kind", 2), ("slot", 9), ("gen", 4))
SLOT_FREE = Layout(("slot", 9), ("gen", 4))
SEND_REQ = Layout(("kind", 3), ("slot", 9), ("gen", 4), ("group", 10), ("seq", 16),
                  ("dtype", 3), ("op", 2), ("elem_count", 11), ("rank", 6),
                  ("multicast", 1), ("dest", 64), ("flags", 4))
SEND_DONE = Layout(("kind", 3), ("slot", 9), ("gen", 4), ("group", 10), ("seq", 16),
                   ("sent", 1), ("poisoned", 1), ("flags", 4))
CTRL_PKT = Layout(("opcode", 8), ("down", 1), ("group", 10), ("seq", 16), ("dtype", 3),
                  ("op", 2), ("elem_count", 11), ("rank", 6), ("nack_reason", 8),
                  ("flags", 4), ("multicast", 1), ("dest", 64))
CMD = Layout(("kind", 2), ("group", 10), ("children", 64), ("parent_port", 6),
             ("up_rank", 6), ("root", 1), ("dtype", 3), ("op", 2), ("quota", 10))
CMD_RSP = Layout(("status", 4), ("state", 2))
TIMER_EVT = Layout(("kind", 3), ("slot", 9), ("gen", 4), ("group", 10), ("seq", 16))
TIMER_ARM = Layout(("kind", 3), ("per_group", 1), ("slot", 9), ("gen", 4), ("group", 10),
                   ("seq", 16), ("disarm", 1))
FAULT = Layout(("kind", 5), ("group", 10), ("seq", 16), ("slot", 9), ("rank", 6))
OWNED_EVT = Layout(("kind", 2), ("slot", 9), ("gen", 4), ("group", 10), ("seq", 16))

COUNTERS = ("membership", "dtype", "op", "count_mismatch", "nack_no_slot", "nack_window",
            "nack_stale", "duplicate", "ctrl_dropped", "unexpected", "replay", "aborted",
            "retx_request", "resend")
# An event can drop two control packets
COUNTER_WIDTHS = {"ctrl_dropped": 2}
PIPE_COUNT = Layout(*((name, COUNTER_WIDTHS.get(name, 1)) for name in COUNTERS))


def pack_array(layout, items):
    """Packed array [n-1:0] of one layout, element 0 in the low bits."""
    word = 0
    for index, item in enumerate(items):
        word |= layout.pack(**item) << (index * layout.width)
    return word


def unpack_element(layout, word, index):
    return layout.unpack((word >> (index * layout.width)) & ((1 << layout.width) - 1))
