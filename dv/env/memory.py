# ==============================================================================
# memory.py : bit flips in the accumulator words of the banks
# ==============================================================================
"""Error injection into the accumulator words through the register-file models.

Every flip is a change of the simulation model's array. Flips of one word are
given in one call, because a write through a handle may not be seen by a read
of it until the simulator has advanced. A word that the bank writes in the
same cycle loses the flip, so inject only into words with no op in flight.
"""

# ==============================================================================
# Word layout
# ==============================================================================

BANKS          = 4
WORDS_PER_SLOT = 8
PAIRS          = 16
PAIR_BITS      = 72
PAIR_DATA_BITS = 64
META_LSB       = PAIRS * PAIR_BITS
WORD_BITS      = 1172

# Metadata fields as (offset from META_LSB, width)
META_FIELDS = {
    "count":  (0, 7),
    "flags":  (7, 4),
    "poison": (11, 1),
    "final":  (12, 1),
    "stored": (13, 1),
    "check":  (14, 6),
}

# ==============================================================================
# Macro tiling of the words
# ==============================================================================

MACRO_ROWS  = 128
MACRO_BITS  = 64
MACRO_BLOCK = "g_128x64"


def bank_of(slot, beat):
    return (slot + beat) % BANKS


def word_index(slot, beat):
    return slot * WORDS_PER_SLOT + (beat >> 2)


def data_bit(lane, bit):
    """Word bit of bit `bit` of lane `lane`."""
    return (lane // 2) * PAIR_BITS + (lane % 2) * 32 + bit


def check_bit(pair, bit):
    """Word bit of check bit `bit` of lane pair `pair`."""
    return pair * PAIR_BITS + PAIR_DATA_BITS + bit


def meta_bit(field, bit=0):
    """Word bit of bit `bit` of a metadata field, the check field included."""
    offset, width = META_FIELDS[field]
    if not 0 <= bit < width:
        raise ValueError(f"metadata field {field} has {width} bits")
    return META_LSB + offset + bit


def locate(slot, beat, bit):
    """Macro row, macro column, line and macro bit that hold a word bit."""
    if not 0 <= bit < WORD_BITS:
        raise ValueError(f"word bit {bit} out of range")
    index = word_index(slot, beat)
    return index // MACRO_ROWS, bit // MACRO_BITS, index % MACRO_ROWS, bit % MACRO_BITS


# ==============================================================================
# Access
# ==============================================================================


def _unsigned(handle):
    raw = handle.value
    return raw.to_unsigned() if hasattr(raw, "to_unsigned") else int(raw)


class AccumulatorRam:
    """The word RAM of one bank, given as its inr_ram_1r1w instance."""

    def __init__(self, ram):
        self.ram = ram

    @classmethod
    def of_bank(cls, bank):
        """From an inr_bank instance (u_ram inside it)."""
        return cls(bank.u_ram)

    @classmethod
    def of_top(cls, top, bank):
        """From inr_top, bank `bank` (g_bank[bank].u_bank.u_ram)."""
        return cls(top.g_bank[bank].u_bank.u_ram)

    def line(self, row, column, line):
        macro = getattr(self.ram.g_macros.g_row[row].g_column[column], MACRO_BLOCK).u_macro
        return macro.mem[line]

    def read(self, slot, beat):
        """The stored word, check bits included."""
        row, _, line, _ = locate(slot, beat, 0)
        word = 0
        for column in range((WORD_BITS + MACRO_BITS - 1) // MACRO_BITS):
            word |= _unsigned(self.line(row, column, line)) << (column * MACRO_BITS)
        return word & ((1 << WORD_BITS) - 1)

    def write(self, slot, beat, word):
        row, _, line, _ = locate(slot, beat, 0)
        for column in range((WORD_BITS + MACRO_BITS - 1) // MACRO_BITS):
            low = column * MACRO_BITS
            field = (1 << min(MACRO_BITS, WORD_BITS - low)) - 1
            handle = self.line(row, column, line)
            pad = _unsigned(handle) & ~field
            handle.value = pad | ((word >> low) & field)

    def flip(self, slot, beat, *bits):
        """Invert the given word bits, writing each macro line once."""
        masks = {}
        for bit in bits:
            row, column, line, macro_bit = locate(slot, beat, bit)
            masks[(row, column, line)] = masks.get((row, column, line), 0) ^ (1 << macro_bit)
        for (row, column, line), mask in masks.items():
            handle = self.line(row, column, line)
            handle.value = _unsigned(handle) ^ mask


def flip_top(top, slot, beat, *bits):
    """Invert word bits of beat `beat` of slot `slot` in the bank that holds it."""
    AccumulatorRam.of_top(top, bank_of(slot, beat)).flip(slot, beat, *bits)


def read_top(top, slot, beat):
    return AccumulatorRam.of_top(top, bank_of(slot, beat)).read(slot, beat)
