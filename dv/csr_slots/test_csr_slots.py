# ==============================================================================
# test_csr_slots.py : CONFIG of a register file with 64 slots
# ==============================================================================

import importlib.util
import sys
from pathlib import Path

import cocotb

HERE = Path(__file__).resolve().parent

# The csr bench's helpers import their model by its bare name. Its folder
# goes last on the path, so that it cannot shadow this bench's own files.
sys.path.append(str(HERE.parent / "csr"))

from csr_model import BY_NAME  # noqa: E402
from test_csr import SEED, CsrBench  # noqa: E402


def build_parameters():
    spec = importlib.util.spec_from_file_location("bench_csr_slots", HERE / "bench.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.PARAMETERS


# CONFIG fields
SLOTS_SHIFT   = 0
GROUPS_SHIFT  = 16
FIELD_MASK    = 0xFFFF
GROUPS        = 1024
DEFAULT_SLOTS = 512


def config_word(slots, groups=GROUPS):
    assert 0 < slots <= FIELD_MASK and 0 < groups <= FIELD_MASK
    return (groups << GROUPS_SHIFT) | (slots << SLOTS_SHIFT)


@cocotb.test()
async def test_config_slot_count(dut):
    """CONFIG reads the build's slot count in 15:0 and the 1,024 groups in 31:16."""
    slots = build_parameters()["SLOT_COUNT"]
    assert config_word(DEFAULT_SLOTS) == BY_NAME["CONFIG"].reset, \
        f"0x{config_word(DEFAULT_SLOTS):08X} differs from the map's CONFIG reset value"
    expected = config_word(slots)

    bench = CsrBench(dut, SEED)
    await bench.start()
    await bench.check("STATUS", 1)
    await bench.check("CONFIG", expected)

    # Read-only, so a write changes nothing
    await bench.write(BY_NAME["CONFIG"].offset, 0xFFFF_FFFF)
    await bench.check("CONFIG", expected)
