# ==============================================================================
# csr_model.py : register map and field layouts of the register file
# ==============================================================================

from dataclasses import dataclass

OKAY = 0
SLVERR = 2

MIN_TIME = 1024
COUNTER_BASE = 0x300
COUNTERS = 25


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    reset: int
    mask: int = 0xFFFF_FFFF
    clamped: bool = False


GRP_CONFIG_MASK = 0x3F | (0x3F << 8) | (1 << 16) | (0x7 << 20) | (0x3 << 24)

REGISTERS = (
    Register("ID", 0x000, "RO", 0x494E_5201),
    Register("CONFIG", 0x004, "RO", 0x0400_0200),
    Register("STATUS", 0x008, "RO", 0),
    Register("TIMEOUT", 0x010, "RW", 4096, clamped=True),
    Register("RETRIES", 0x014, "RW", 3, 0xF),
    Register("RETENTION", 0x018, "RW", 16384, clamped=True),
    Register("IRQ_STATUS", 0x020, "RO", 0),
    Register("IRQ_ENABLE", 0x024, "RW", 0, 0x1),
    Register("GRP_ID", 0x100, "RW", 0, 0x3FF),
    Register("GRP_CHILDREN_LO", 0x104, "RW", 0),
    Register("GRP_CHILDREN_HI", 0x108, "RW", 0),
    Register("GRP_CONFIG", 0x10C, "RW", 0, GRP_CONFIG_MASK),
    Register("GRP_QUOTA", 0x110, "RW", 0, 0x3FF),
    Register("GRP_CMD", 0x114, "WO", 0),
    Register("GRP_STATUS", 0x118, "RO", 0),
    Register("GRP_BASE", 0x11C, "RW", 0, 0xFFFF),
    Register("FAULT_HEAD0", 0x200, "RO", 0),
    Register("FAULT_HEAD1", 0x204, "RO", 0),
    Register("FAULT_HEAD2", 0x208, "RO", 0),
    Register("FAULT_POP", 0x20C, "WO", 0),
    Register("FAULT_LEVEL", 0x210, "RO", 0),
    Register("FAULT_OVERFLOW", 0x214, "RO", 0),
)

BY_NAME = {register.name: register for register in REGISTERS}

LISTED = {register.offset for register in REGISTERS} | {
    COUNTER_BASE + 4 * index for index in range(COUNTERS)}

# Command, status and state codes
CMD_CREATE = 1
CMD_DESTROY = 2
CMD_QUERY = 3
STATUS_CODES = range(6)
GROUP_STATES = range(3)


def stored_value(register, data):
    """Value a register holds after an accepted write of data."""
    if register.clamped:
        return max(data, MIN_TIME)
    return data & register.mask


def write_outcome(expected, register, data):
    """Response and new value of a write, given the values now held.

    RETENTION must stay at least four times TIMEOUT, compared after the lower
    limit. A write that would break the rule answers SLVERR and changes nothing.
    """
    value = stored_value(register, data)
    if register.name == "TIMEOUT" and 4 * value > expected["RETENTION"]:
        return SLVERR, expected["TIMEOUT"]
    if register.name == "RETENTION" and value < 4 * expected["TIMEOUT"]:
        return SLVERR, expected["RETENTION"]
    return OKAY, value


def grp_config_fields(value):
    return {
        "parent_port": value & 0x3F,
        "up_rank": (value >> 8) & 0x3F,
        "root": (value >> 16) & 1,
        "dtype": (value >> 20) & 0x7,
        "op": (value >> 24) & 0x3,
    }


def grp_status_word(busy, status, state):
    return int(busy) | (status << 4) | (state << 8)


# ==============================================================================
# Struct layouts at the unit's ports
# ==============================================================================

FAULT_FIELDS = (("kind", 5), ("group", 10), ("seq", 16), ("slot", 9), ("rank", 6))
CMD_FIELDS = (("base", 16), ("kind", 2), ("group", 10), ("children", 64), ("parent_port", 6), ("up_rank", 6),
              ("root", 1), ("dtype", 3), ("op", 2), ("quota", 9))


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def fault_head_words(record):
    """FAULT_HEAD0 to FAULT_HEAD2 for a record, or zeros for none."""
    if record is None:
        return (0, 0, 0)
    return ((1 << 31) | (record["kind"] << 24) | record["group"],
            record["seq"] | (record["slot"] << 16),
            record["rank"])
