# ==============================================================================
# __init__.py : reference model of the tree node
# ==============================================================================

from .crc import crc32c, crc32c_bitwise
from .node import (RETRY_STEPS, TIMER_EARLY, TIMER_LATE, WAITING_SENDS, Entry,
                   Expected, FaultRecord, Group, GroupConfig, NodeModel,
                   Operation, Outcome, State, retry_bound)
from .numeric import (DTYPE_NAMES, ELEMENT_BYTES, NUMPY_TYPE, OPERATOR_NAMES,
                      ElementCheck, Reduction, accumulation_type, from_bytes,
                      narrow, to_bytes, widen)
from .packet import (BEAT_BYTES, COUNTERS, FULL_KEEP, GROUP_VISIT_PERIOD,
                     GROUPS, HEADER_BYTES, MAX_ELEMENTS, OUTSTANDING, PORTS,
                     REG_RESET, SEQUENCE_RANGE, SLOT_VISIT_PERIOD, SLOTS,
                     TIMER_MINIMUM, WINDOW, Beat, Command, CommandStatus, Counter, DType,
                     Direction, EgressPacket, FaultKind, Flag, Frame,
                     GroupState, Header, NackReason, Opcode, Operator, Reg,
                     build_frame, contiguous_keep, counter_address,
                     group_config_word, group_status_fields)
