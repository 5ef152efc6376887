# ==============================================================================
# __init__.py : cocotb environment of inr_top
# ==============================================================================

from .axis import EgressSink, IngressSource, Pattern, Transfer
from .inr import (CLOCK_PERIOD_PS, SLICE_PORTS, SLICES, SLVERR, SWEEP_CYCLES,
                  Inr, mask_of, packet_filter, ports_of, slice_of)
from .scoreboard import Scoreboard
from .traffic import GroupTraffic, run_groups
