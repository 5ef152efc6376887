# ==============================================================================
# test_decisions.py : event pipeline decision table, cell by cell
# ==============================================================================

import random
from dataclasses import dataclass, field

import cocotb
import numpy as np

from env import SLICE_PORTS, SLICES, Inr, mask_of, slice_of
from model import (HEADER_BYTES, PORTS, SEQUENCE_RANGE, SLOT_VISIT_PERIOD,
                   Counter, Direction, DType, FaultKind, Header, NackReason,
                   Opcode, build_frame, to_bytes)

# Cycles for a one-beat packet to cross the engine
TRANSIT = 200

# Aborts wait this long after a contribution, so that no beat is still merging
MERGE_CYCLES = 100

# INT32 elements per packet, one beat with the header
COUNT = 8

# Timers of the timed cells
TIMEOUT   = 1024
RETENTION = 4096

# Seeds of the table's own choices, independent of the bench seed
DIRECTED_SEED = 11
TIMED_SEED    = 12
MIXED_SEED    = 13

# Rounds of the mixed test and decisions fired together in each
MIXED_ROUNDS    = 36
CELLS_PER_ROUND = 4

# Free slots a round may need. Retained slots stay held under the quiet
# retention, so the mixed test resets the engine when fewer remain.
ROUND_SLOTS = 32

# Decision packets of a round enter within this many cycles, unless two share an ingress
FIRE_SPREAD = 4


# ==============================================================================
# Decision table
# ==============================================================================
#
# setup steps and the fire packet name a sequence by its distance from the
# group's base and a sender by letter: a, b and c are children, x is a port
# outside the children mask and p is the parent port (downward packets).
#
#   open D S          contribution from S
#   complete D        the other children contribute, then wait for the phase send
#   answer D          the parent's RESULT, then wait for its multicast
#   abort D S         ABORT from S (p for the parent), then wait for ABORT down
#   destroy           destroy command, group left CLOSING
#   wait_retention    one retention time and a wheel period
#   wait_free         query until the group is FREE
#
# fire is one packet: contribution D S [count=N], result D [count=N]
# [truncate], retx D, nack D REASON, abort D S.


@dataclass(frozen=True)
class Cell:
    name: str
    packet: str
    state: str
    outcome: str
    sends: tuple = ()
    faults: tuple = ()
    counts: tuple = ()
    root: bool = False
    children: int = 2
    quota: int = 0
    setup: tuple = ()
    fire: str | None = None
    driven_by: str | None = None

    @property
    def timed(self) -> bool:
        return any(step.startswith("wait_") for step in self.setup)


STALE_NACK  = dict(outcome="nack_stale", sends=("nack",), faults=(FaultKind.STALE,), counts=("NACK_STALE",))
UNEXPECTED  = dict(outcome="unexpected", counts=("UNEXPECTED",))
MEMBERSHIP  = dict(outcome="dropped", faults=(FaultKind.HDR_MEMBERSHIP,), counts=("HDR_MEMBERSHIP",))
MISMATCH    = dict(outcome="dropped", faults=(FaultKind.COUNT_MISMATCH,), counts=("COUNT_MISMATCH",))
ABORT_BOTH  = dict(outcome="aborted", sends=("abort_down", "abort_up"), faults=(FaultKind.ABORT_RECEIVED,),
                   counts=("ABORTS",))
ABORT_DOWN  = dict(outcome="aborted", sends=("abort_down",), faults=(FaultKind.ABORT_RECEIVED,),
                   counts=("ABORTS",))
RELEASED_1  = ("open 0 a", "complete 1", "answer 1", "complete 5")

CELLS = [
    # Contribution from a child
    Cell("contribution_idle_own_quota", "CONTRIBUTION", "IDLE, own quota", "accepted",
         root=True, quota=1, fire="contribution 0 a", driven_by="top::test_quota_limits"),
    Cell("contribution_idle_shared_pool", "CONTRIBUTION", "IDLE, shared pool", "accepted",
         root=True, fire="contribution 0 a", driven_by="top::test_no_free_slot"),
    Cell("contribution_idle_no_slot", "CONTRIBUTION", "IDLE, no slot", "nack_no_slot",
         sends=("nack",), counts=("NACK_NO_SLOT",), driven_by="top::test_no_free_slot"),
    Cell("contribution_idle_closing", "CONTRIBUTION", "IDLE, group CLOSING", root=True,
         setup=("open 0 a", "destroy"), fire="contribution 1 a", driven_by="top::test_group_lifecycle",
         **STALE_NACK),
    Cell("contribution_collect_new", "CONTRIBUTION", "COLLECT, bit clear", "accepted",
         root=True, children=3, setup=("open 0 a",), fire="contribution 0 b",
         driven_by="top::test_root_reduction"),
    Cell("contribution_collect_completes", "CONTRIBUTION", "COLLECT, last bit", "complete",
         sends=("partial",), setup=("open 0 a",), fire="contribution 0 b", driven_by="top::test_duplicates"),
    Cell("contribution_collect_completes_root", "CONTRIBUTION", "COLLECT, last bit, root", "complete",
         sends=("root_multicast",), root=True, setup=("open 0 a",), fire="contribution 0 b",
         driven_by="top::test_duplicates"),
    Cell("contribution_collect_duplicate", "CONTRIBUTION", "COLLECT, bit set", "duplicate",
         counts=("DUPLICATES",), root=True, setup=("open 0 a",), fire="contribution 0 a",
         driven_by="top::test_duplicates"),
    Cell("contribution_upwait_duplicate", "CONTRIBUTION", "UPWAIT", "duplicate",
         counts=("DUPLICATES",), setup=("complete 0",), fire="contribution 0 b",
         driven_by="top::test_duplicates"),
    Cell("contribution_retain_root", "CONTRIBUTION", "RETAIN, data complete, root", "replay",
         sends=("replay",), counts=("REPLAYS",), root=True, setup=("complete 0",), fire="contribution 0 a",
         driven_by="top::test_duplicates"),
    Cell("contribution_retain", "CONTRIBUTION", "RETAIN, data complete", "replay",
         sends=("replay",), counts=("REPLAYS",), setup=("complete 0", "answer 0"), fire="contribution 0 b",
         driven_by="top::test_duplicates"),
    Cell("contribution_retain_unsent", "CONTRIBUTION", "RETAIN, multicast not finished", "duplicate",
         counts=("DUPLICATES",), driven_by="recovery::test_resend_crosses_result"),
    Cell("contribution_retain_poisoned", "CONTRIBUTION", "RETAIN, slot poisoned", "abort_to_sender",
         sends=("abort_child",), faults=(FaultKind.POISONED_RETAIN,), driven_by="ecc::test_ecc_poisoned_retain"),
    Cell("contribution_aborted", "CONTRIBUTION", "ABORTED", "abort_to_sender",
         sends=("abort_child",), setup=("open 0 a", "abort 0 b"), fire="contribution 0 a",
         driven_by="control::test_parent_control"),
    Cell("contribution_released_by_deadline", "CONTRIBUTION", "RELEASED by the group deadline",
         driven_by="cases::test_model_cases", **STALE_NACK),
    Cell("contribution_released_retain", "CONTRIBUTION", "RELEASED from RETAIN by s + 4", root=True,
         setup=("open 0 a", "complete 1", "complete 5"), fire="contribution 1 a", **STALE_NACK),
    Cell("contribution_released_aborted", "CONTRIBUTION", "RELEASED from ABORTED by s + 4", root=True,
         setup=("open 0 a", "abort 1 b", "complete 5"), fire="contribution 1 a", **STALE_NACK),
    Cell("contribution_released_idle", "CONTRIBUTION", "RELEASED from IDLE by s + 4", root=True,
         setup=("open 0 a", "complete 5"), fire="contribution 1 b", **STALE_NACK),
    Cell("contribution_older", "CONTRIBUTION", "older than the base", root=True,
         fire="contribution -1 a", driven_by="top::test_window_edges", **STALE_NACK),
    Cell("contribution_older_limit", "CONTRIBUTION", "distance 32,768", root=True,
         fire="contribution 32768 a", driven_by="top::test_window_edges", **STALE_NACK),
    Cell("contribution_past", "CONTRIBUTION", "past the window", "nack_window",
         sends=("nack",), counts=("NACK_WINDOW",), root=True, fire="contribution 8 a",
         driven_by="top::test_window_edges"),
    Cell("contribution_past_limit", "CONTRIBUTION", "distance 32,767", "nack_window",
         sends=("nack",), counts=("NACK_WINDOW",), root=True, fire="contribution 32767 a",
         driven_by="top::test_window_edges"),
    Cell("contribution_collect_closing", "CONTRIBUTION", "COLLECT, group CLOSING", "complete",
         sends=("root_multicast",), root=True, setup=("open 0 a", "destroy"), fire="contribution 0 b"),
    Cell("contribution_past_closing", "CONTRIBUTION", "past the window, group CLOSING", "nack_window",
         sends=("nack",), counts=("NACK_WINDOW",), root=True, setup=("open 0 a", "destroy"),
         fire="contribution 8 b"),
    Cell("contribution_retain_closing", "CONTRIBUTION", "RETAIN, group CLOSING", "replay",
         sends=("replay",), counts=("REPLAYS",), root=True, setup=("complete 0", "destroy"),
         fire="contribution 0 a", driven_by="top::test_group_lifecycle"),
    Cell("contribution_closed", "CONTRIBUTION", "closed period, destroyed empty", root=True,
         setup=("destroy",), fire="contribution 0 a", **STALE_NACK),
    Cell("contribution_count_collect", "CONTRIBUTION", "COLLECT, other count", root=True,
         setup=("open 0 a",), fire="contribution 0 b count=9", driven_by="top::test_header_errors", **MISMATCH),
    Cell("contribution_count_retain", "CONTRIBUTION", "RETAIN, other count", root=True,
         setup=("complete 0",), fire="contribution 0 a count=9", **MISMATCH),
    Cell("contribution_count_aborted", "CONTRIBUTION", "ABORTED, other count", "abort_to_sender",
         sends=("abort_child",), setup=("open 0 a", "abort 0 b"), fire="contribution 0 a count=9"),
    Cell("contribution_downward", "CONTRIBUTION", "downward", fire="contribution 0 p",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("contribution_downward_root", "CONTRIBUTION", "downward, root", root=True,
         fire="contribution 0 p", **MEMBERSHIP),
    Cell("contribution_not_child", "CONTRIBUTION", "rank not a child", root=True,
         fire="contribution 0 x", driven_by="top::test_header_errors", **MEMBERSHIP),

    # RESULT from the parent
    Cell("result_upwait", "RESULT", "UPWAIT", "stored", sends=("result_multicast",),
         setup=("complete 0",), fire="result 0", driven_by="control::test_parent_control"),
    Cell("result_upwait_count", "RESULT", "UPWAIT, other count", setup=("complete 0",),
         fire="result 0 count=9", **MISMATCH),
    Cell("result_upwait_truncated", "RESULT", "UPWAIT, payload truncated", "stored",
         sends=("result_multicast", "abort_down"), faults=(FaultKind.TRUNCATED, FaultKind.POISON),
         counts=("TRUNCATED", "DISCARDS", "ABORTS"), setup=("complete 0",), fire="result 0 truncate"),
    Cell("result_upwait_closing", "RESULT", "UPWAIT, group CLOSING", "stored", sends=("result_multicast",),
         setup=("complete 0", "destroy"), fire="result 0"),
    Cell("result_idle", "RESULT", "IDLE", fire="result 0",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("result_collect", "RESULT", "COLLECT", setup=("open 0 a",), fire="result 0",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("result_retain", "RESULT", "RETAIN", setup=("complete 0", "answer 0"), fire="result 0",
         driven_by="control::test_parent_control", **UNEXPECTED),
    Cell("result_aborted", "RESULT", "ABORTED", setup=("open 0 a", "abort 0 b"), fire="result 0",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("result_released", "RESULT", "RELEASED", setup=RELEASED_1, fire="result 1",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("result_older", "RESULT", "older than the base", fire="result -1", **UNEXPECTED),
    Cell("result_past", "RESULT", "past the window", fire="result 8", **UNEXPECTED),
    Cell("result_root", "RESULT", "root", root=True, fire="result 0",
         driven_by="top::test_header_errors", **MEMBERSHIP),
    Cell("result_closed", "RESULT", "closed period", setup=("destroy",), fire="result 0", **STALE_NACK),

    # Retransmit request from the parent
    Cell("retx_upwait", "RETX_REQUEST", "UPWAIT, data complete", "resend", sends=("resend",),
         counts=("RESENDS",), setup=("complete 0",), fire="retx 0", driven_by="control::test_parent_control"),
    Cell("retx_upwait_unsent", "RETX_REQUEST", "UPWAIT, partial not finished",
         driven_by="recovery::test_parent_retx_every_state", **UNEXPECTED),
    Cell("retx_idle", "RETX_REQUEST", "IDLE", "forward", sends=("retx",), counts=("RETX_REQUESTS",),
         fire="retx 0", driven_by="recovery::test_parent_retx_every_state"),
    Cell("retx_collect", "RETX_REQUEST", "COLLECT", setup=("open 0 a",), fire="retx 0",
         driven_by="recovery::test_parent_retx_every_state", **UNEXPECTED),
    Cell("retx_retain", "RETX_REQUEST", "RETAIN", setup=("complete 0", "answer 0"), fire="retx 0",
         driven_by="recovery::test_parent_retx_every_state", **UNEXPECTED),
    Cell("retx_aborted", "RETX_REQUEST", "ABORTED", setup=("open 0 a", "abort 0 p"), fire="retx 0",
         driven_by="recovery::test_parent_retx_every_state", **UNEXPECTED),
    Cell("retx_released", "RETX_REQUEST", "RELEASED", setup=RELEASED_1, fire="retx 1",
         driven_by="recovery::test_parent_retx_every_state", **UNEXPECTED),
    Cell("retx_older", "RETX_REQUEST", "older than the base", fire="retx -1",
         driven_by="recovery::test_parent_retx_every_state", **UNEXPECTED),
    Cell("retx_past", "RETX_REQUEST", "past the window", fire="retx 8",
         driven_by="recovery::test_parent_retx_every_state", **UNEXPECTED),
    Cell("retx_root", "RETX_REQUEST", "root", root=True, fire="retx 0",
         driven_by="recovery::test_parent_retx_every_state", **MEMBERSHIP),
    Cell("retx_idle_closing", "RETX_REQUEST", "IDLE, group CLOSING", "forward", sends=("retx",),
         counts=("RETX_REQUESTS",), setup=("open 0 a", "destroy"), fire="retx 1"),
    Cell("retx_closed", "RETX_REQUEST", "closed period", setup=("destroy",), fire="retx 0", **STALE_NACK),

    # NACK from the parent
    Cell("nack_no_slot_upwait", "NACK", "UPWAIT, no slot", "resend_later", setup=("complete 0",),
         fire="nack 0 no_slot", driven_by="control::test_parent_control"),
    Cell("nack_window_upwait", "NACK", "UPWAIT, window", "resend_later", setup=("complete 0",),
         fire="nack 0 window", driven_by="control::test_parent_control"),
    Cell("nack_stale_upwait", "NACK", "UPWAIT, stale", setup=("complete 0",), fire="nack 0 stale",
         driven_by="control::test_parent_control", **ABORT_DOWN),
    Cell("nack_idle", "NACK", "IDLE", fire="nack 0 stale",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("nack_collect", "NACK", "COLLECT", setup=("open 0 a",), fire="nack 0 stale",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("nack_retain", "NACK", "RETAIN", setup=("complete 0", "answer 0"), fire="nack 0 stale",
         driven_by="control::test_parent_control", **UNEXPECTED),
    Cell("nack_aborted", "NACK", "ABORTED", setup=("open 0 a", "abort 0 b"), fire="nack 0 window",
         driven_by="recovery::test_nack_after_abort", **UNEXPECTED),
    Cell("nack_released", "NACK", "RELEASED", setup=RELEASED_1, fire="nack 1 stale",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("nack_older", "NACK", "older than the base", fire="nack -1 stale", **UNEXPECTED),
    Cell("nack_past", "NACK", "past the window", fire="nack 8 no_slot", **UNEXPECTED),
    Cell("nack_root", "NACK", "root", root=True, fire="nack 0 stale", **MEMBERSHIP),
    Cell("nack_closed", "NACK", "closed period", setup=("destroy",), fire="nack 0 stale", **STALE_NACK),

    # ABORT from a child or the parent
    Cell("abort_child_idle", "ABORT", "IDLE, from a child", fire="abort 0 a",
         driven_by="top::test_truncated_and_overlength", **ABORT_BOTH),
    Cell("abort_child_collect", "ABORT", "COLLECT, from a child", setup=("open 0 a",), fire="abort 0 b",
         driven_by="control::test_parent_control", **ABORT_BOTH),
    Cell("abort_child_upwait", "ABORT", "UPWAIT, from a child", setup=("complete 0",), fire="abort 0 a",
         driven_by="cases::test_model_cases", **ABORT_BOTH),
    Cell("abort_parent_idle", "ABORT", "IDLE, from the parent", fire="abort 0 p",
         driven_by="control::test_parent_control", **ABORT_DOWN),
    Cell("abort_parent_collect", "ABORT", "COLLECT, from the parent", setup=("open 0 a",), fire="abort 0 p",
         driven_by="control::test_parent_control", **ABORT_DOWN),
    Cell("abort_parent_upwait", "ABORT", "UPWAIT, from the parent", setup=("complete 0",), fire="abort 0 p",
         driven_by="recovery::test_nack_after_abort", **ABORT_DOWN),
    Cell("abort_child_idle_root", "ABORT", "IDLE, from a child, root", root=True, fire="abort 0 a",
         **ABORT_DOWN),
    Cell("abort_child_collect_root", "ABORT", "COLLECT, from a child, root", root=True, setup=("open 0 a",),
         fire="abort 0 b", driven_by="control::test_root_control", **ABORT_DOWN),
    Cell("abort_child_retain_root", "ABORT", "RETAIN, from a child, root", root=True, setup=("complete 0",),
         fire="abort 0 a", driven_by="control::test_root_control", **UNEXPECTED),
    Cell("abort_child_retain", "ABORT", "RETAIN, from a child", setup=("complete 0", "answer 0"),
         fire="abort 0 a", driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("abort_parent_retain", "ABORT", "RETAIN, from the parent", setup=("complete 0", "answer 0"),
         fire="abort 0 p", driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("abort_child_aborted", "ABORT", "ABORTED, from a child", setup=("open 0 a", "abort 0 b"),
         fire="abort 0 a", driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("abort_parent_aborted", "ABORT", "ABORTED, from the parent", setup=("open 0 a", "abort 0 b"),
         fire="abort 0 p", driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("abort_parent_released", "ABORT", "RELEASED, from the parent", setup=RELEASED_1, fire="abort 1 p",
         driven_by="control::test_wrong_direction_every_state", **UNEXPECTED),
    Cell("abort_child_older", "ABORT", "older than the base, from a child", fire="abort -1 a", **UNEXPECTED),
    Cell("abort_child_past", "ABORT", "past the window, from a child", fire="abort 8 a", **UNEXPECTED),
    Cell("abort_parent_older", "ABORT", "older than the base, from the parent", fire="abort -1 p",
         **UNEXPECTED),
    Cell("abort_parent_past", "ABORT", "past the window, from the parent", fire="abort 8 p", **UNEXPECTED),
    Cell("abort_parent_root", "ABORT", "from the parent, root", root=True, fire="abort 0 p", **MEMBERSHIP),
    Cell("abort_child_idle_closing", "ABORT", "IDLE, from a child, group CLOSING",
         setup=("open 0 a", "destroy"), fire="abort 1 b", **ABORT_BOTH),
    Cell("abort_child_closed", "ABORT", "closed period, from a child", setup=("destroy",), fire="abort 0 a",
         **STALE_NACK),
    Cell("abort_parent_closed", "ABORT", "closed period, from the parent", setup=("destroy",),
         fire="abort 0 p", **STALE_NACK),

    # Timers and commands where they meet packets
    Cell("timer_retry_collect", "retry deadline", "COLLECT", "retx", sends=("retx",),
         counts=("RETX_REQUESTS",), driven_by="control::test_retry_deadlines"),
    Cell("timer_retry_upwait", "retry deadline", "UPWAIT, data complete", "resend", sends=("resend",),
         counts=("RESENDS",), driven_by="control::test_retry_deadlines"),
    Cell("timer_abort_deadline", "abort deadline", "COLLECT or UPWAIT", "aborted",
         sends=("abort_down", "abort_up"), faults=(FaultKind.ABORT_TIMEOUT,), counts=("ABORTS",),
         driven_by="control::test_retry_deadlines"),
    Cell("timer_idle_base", "group deadline", "IDLE base, later entry opened from below", "released",
         driven_by="cases::test_model_cases"),
    Cell("retention_expired", "CONTRIBUTION", "RETAIN past its retention", root=True,
         setup=("complete 0", "wait_retention"), fire="contribution 0 a", **STALE_NACK),
    Cell("closed_after_drain", "CONTRIBUTION", "closed period after the retained entries",
         driven_by="top::test_group_lifecycle", **STALE_NACK),
    Cell("group_freed", "CONTRIBUTION", "group FREE after its closed period", root=True,
         setup=("destroy", "wait_free"), fire="contribution 0 a", **MEMBERSHIP),
    Cell("command_status", "create, destroy, query", "FREE, ACTIVE, CLOSING", "status",
         driven_by="top::test_group_lifecycle, top::test_create_precedence"),
]


def directed_cells() -> list:
    return [cell for cell in CELLS if cell.driven_by is None and cell.fire is not None and not cell.timed]


def timed_cells() -> list:
    return [cell for cell in CELLS if cell.driven_by is None and cell.fire is not None and cell.timed]


def mixed_cells() -> list:
    return [cell for cell in CELLS if cell.fire is not None and not cell.timed]


# ==============================================================================
# Driving the cells
# ==============================================================================


@dataclass
class Trial:
    cell: Cell
    gid: int
    base: int
    ports: dict
    arrived: dict = field(default_factory=dict)
    transfer: object = None
    sent_mark: int = 0
    fault_mark: int = 0

    def seq(self, distance: int) -> int:
        return (self.base + distance) % SEQUENCE_RANGE


class Table:
    def __init__(self, inr: Inr, seed: int, first_gid: int):
        self.inr = inr
        self.rng = random.Random(seed)
        self.next_gid = first_gid
        self.sent = {}
        self.counter_offset = np.zeros(len(Counter), dtype=np.int64)
        self.error_mark = 0
        self.unmatched_mark = 0
        inr.model.listeners.append(self._emitted)

    def _emitted(self, expected):
        self.sent.setdefault(expected.header.group, []).append(expected.kind)

    # --------------------------------------------------------------------------
    # Group and setup
    # --------------------------------------------------------------------------

    def _ports(self, cell: Cell) -> dict:
        slices = self.rng.sample(range(SLICES), cell.children)
        children = [index * SLICE_PORTS + self.rng.randrange(SLICE_PORTS) for index in slices]
        others = [port for port in range(PORTS) if port not in children]
        parent, outsider = self.rng.sample(others, 2)
        ports = dict(zip("abc", children))
        ports.update(p=parent, x=outsider)
        return ports

    async def prepare(self, cell: Cell) -> Trial:
        gid = self.next_gid
        self.next_gid += 1
        ports = self._ports(cell)
        children = [ports[name] for name in "abc"[:cell.children]]
        base = self.rng.randrange(SEQUENCE_RANGE)
        await self.inr.group_create(gid=gid, children=mask_of(children), parent_port=ports["p"],
                                    root=cell.root, dtype="int32", op="sum", quota=cell.quota,
                                    rank=self.rng.randrange(PORTS), base=base)
        trial = Trial(cell, gid, base, ports)
        for step in cell.setup:
            await self._step(trial, step.split())
        await self.inr.cycles(TRANSIT)
        return trial

    def _data(self, trial: Trial, port: int, count: int = COUNT) -> np.ndarray:
        return (np.arange(count, dtype=np.int32) + 1) * (port + 1) + trial.gid

    async def _contribute(self, trial: Trial, distance: int, name: str):
        port = trial.ports[name]
        seq = trial.seq(distance)
        trial.arrived.setdefault(distance, set()).add(name)
        await self.inr.contribute(port=port, gid=trial.gid, seq=seq, data=self._data(trial, port))

    async def _step(self, trial: Trial, words: list):
        inr = self.inr
        action = words[0]
        distance = int(words[1]) if len(words) > 1 else 0
        seq = trial.seq(distance)

        if action == "open":
            await self._contribute(trial, distance, words[2])

        elif action == "complete":
            for name in "abc"[:trial.cell.children]:
                if name not in trial.arrived.get(distance, set()):
                    await self._contribute(trial, distance, name)
            if trial.cell.root:
                await inr.wait_multicast(trial.gid, seq)
            else:
                await inr.expect_up(trial.gid, seq)
            await inr.cycles(TRANSIT)

        elif action == "answer":
            await inr.parent_result(trial.gid, seq, self._data(trial, trial.ports["p"]))
            await inr.wait_multicast(trial.gid, seq)
            await inr.cycles(TRANSIT)

        elif action == "abort":
            await inr.cycles(MERGE_CYCLES)
            if words[2] == "p":
                await inr.parent_control(Opcode.ABORT, trial.gid, seq)
            else:
                await inr.child_abort(port=trial.ports[words[2]], gid=trial.gid, seq=seq)
            await inr.wait_abort(trial.gid, seq, Direction.DOWN)

        elif action == "destroy":
            await inr.group_destroy(trial.gid, wait_free=False)

        elif action == "wait_retention":
            await inr.cycles(inr.model.retention + SLOT_VISIT_PERIOD + TRANSIT)

        elif action == "wait_free":
            await inr.group_destroy_wait(trial.gid)

        else:
            raise ValueError(f"{trial.cell.name}: unknown setup step {words}")

    # --------------------------------------------------------------------------
    # Decision packet
    # --------------------------------------------------------------------------

    def decision(self, trial: Trial) -> tuple:
        inr = self.inr
        words = trial.cell.fire.split()
        kind, distance = words[0], int(words[1])
        seq = trial.seq(distance)
        options = {word.split("=")[0]: word.split("=")[-1] for word in words[2:]}
        count = int(options.get("count", COUNT))
        parent = trial.ports["p"]

        if kind == "contribution":
            name = words[2]
            port = trial.ports[name]
            data = self._data(trial, port, count)
            if name == "p":
                return slice_of(port), inr.contribution_frame(port, trial.gid, seq, data,
                                                              direction=Direction.DOWN, rank=0)
            return slice_of(port), inr.contribution_frame(port, trial.gid, seq, data)

        if kind == "result":
            header = Header(opcode=Opcode.RESULT, dtype=DType.INT32, operator=0, direction=Direction.DOWN,
                            group=trial.gid, seq=seq, rank=0, count=count)
            frame = build_frame(header, to_bytes(self._data(trial, parent, count), DType.INT32))
            # Payload ends inside element 1
            if "truncate" in options:
                frame = inr.truncated(frame, HEADER_BYTES + 5)
            return slice_of(parent), frame

        if kind == "retx":
            return slice_of(parent), inr.control_frame(Opcode.RETX_REQUEST, trial.gid, seq, 0, Direction.DOWN)

        if kind == "nack":
            reason = NackReason[words[2].upper()]
            return slice_of(parent), inr.control_frame(Opcode.NACK, trial.gid, seq, 0, Direction.DOWN, reason)

        if kind == "abort":
            if words[2] == "p":
                return slice_of(parent), inr.control_frame(Opcode.ABORT, trial.gid, seq, 0, Direction.DOWN)
            port = trial.ports[words[2]]
            return slice_of(port), inr.control_frame(Opcode.ABORT, trial.gid, seq, port, Direction.UP)

        raise ValueError(f"{trial.cell.name}: unknown packet {words}")

    async def fire(self, trials: list, echo: bool = False):
        """Release the decision packets of a round in planned cycles, at most
        FIRE_SPREAD apart unless two share an ingress. With echo, a copy of
        each follows on its ingress one to three cycles later."""
        inr = self.inr
        plan = []
        taken = set()

        def place(ingress, frame, trial, offset):
            while (ingress, offset) in taken:
                offset += 1
            taken.add((ingress, offset))
            plan.append((offset, ingress, frame, trial))
            return offset

        for trial in trials:
            ingress, frame = self.decision(trial)
            offset = place(ingress, frame, trial, self.rng.randrange(FIRE_SPREAD) if len(trials) > 1 else 0)
            if echo:
                place(ingress, frame, None, offset + 1 + self.rng.randrange(3))
        plan.sort(key=lambda item: item[0])

        # Marks of the round
        for trial in trials:
            trial.sent_mark = len(self.sent.get(trial.gid, []))
            trial.fault_mark = len(inr.model.faults)
        counters_before = inr.model.counters.copy()

        names = ", ".join(trial.cell.name for trial in trials)
        transfers = await inr.send_apart([(offset, ingress, frame) for offset, ingress, frame, _ in plan], names)
        for transfer, (_, _, _, trial) in zip(transfers, plan):
            if trial is not None:
                trial.transfer = transfer
        return counters_before

    # --------------------------------------------------------------------------
    # Checks
    # --------------------------------------------------------------------------

    def cell_problems(self, trial: Trial, echo: bool = False) -> list:
        """The model's decision against the table. After an echo only the
        first packet's decision is the cell's own."""
        cell = trial.cell
        outcome = trial.transfer.outcome
        problems = []
        if outcome.action != cell.outcome:
            problems.append(f"model decides {outcome.action}, the table says {cell.outcome}")
        if echo:
            return [f"{cell.name} (group {trial.gid}): {problem}" for problem in problems]
        sent = sorted(self.sent.get(trial.gid, [])[trial.sent_mark:])
        if sent != sorted(cell.sends):
            problems.append(f"model sends {sent}, the table says {sorted(cell.sends)}")
        faults = sorted(record.kind.name for record in self.inr.model.faults[trial.fault_mark:]
                        if record.group == trial.gid)
        wanted = sorted(kind.name for kind in cell.faults)
        if faults != wanted:
            problems.append(f"model records {faults}, the table says {wanted}")
        return [f"{cell.name} (group {trial.gid}): {problem}" for problem in problems]

    def count_problems(self, trials: list, before) -> list:
        wanted = np.zeros(len(Counter), dtype=np.int64)
        for trial in trials:
            for name in trial.cell.counts:
                wanted[Counter[name]] += 1
        rise = self.inr.model.counters - before
        names = [trial.cell.name for trial in trials]
        return [f"{names}: model counts {Counter(index).name} +{rise[index]}, the table says +{wanted[index]}"
                for index in range(len(Counter)) if rise[index] != wanted[index]]

    async def port_problems(self) -> list:
        """The design's packets, fault records and counters against the model."""
        inr = self.inr
        scoreboard = inr.scoreboard
        problems = list(scoreboard.errors[self.error_mark:])
        self.error_mark = len(scoreboard.errors)
        problems += [f"unexpected packet: {packet.describe()}" for packet in scoreboard.unmatched[self.unmatched_mark:]]
        self.unmatched_mark = len(scoreboard.unmatched)
        problems += [f"missing packet: {expected.describe()}" for expected in scoreboard.outstanding]

        await inr.faults(timeout=0)
        problems += inr.fault_problems()
        inr.fault_log = []
        inr.model.faults = []

        # A failed round sets a new baseline, so that later rounds are judged alone
        seen = np.array(await inr.read_counters(), dtype=np.int64)
        mismatches = inr.counter_mismatches(list(seen - self.counter_offset))
        if mismatches:
            self.counter_offset = seen - inr.model.counters
        return problems + mismatches

    async def restart(self):
        inr = self.inr
        inr.log.info("reset with %d slots unreserved", inr.model.unreserved())
        await inr.reset()
        await inr.wait_initialized()
        await inr.configure()
        self.error_mark = 0
        self.unmatched_mark = 0
        self.counter_offset[:] = 0

    async def round(self, cells: list, echo: bool = False) -> list:
        if self.inr.model.unreserved() < ROUND_SLOTS:
            await self.restart()
        trials = []

        async def one(cell):
            trials.append(await self.prepare(cell))
        tasks = [cocotb.start_soon(one(cell)) for cell in cells]
        for task in tasks:
            await task
        before = await self.fire(trials, echo)
        problems = []
        await self.inr.wait_idle(timeout=3000)
        await self.inr.cycles(TRANSIT)
        for trial in trials:
            problems += self.cell_problems(trial, echo)
        if not echo:
            problems += self.count_problems(trials, before)
        names = ", ".join(trial.cell.name for trial in trials)
        problems += [f"{names}: {problem}" for problem in await self.port_problems()]
        for problem in problems:
            self.inr.log.error(problem)
        return problems


async def run_cells(inr: Inr, table: Table, rounds: list, echo_every: int = 0):
    failed = []
    for index, cells in enumerate(rounds):
        echo = bool(echo_every) and index % echo_every == echo_every - 1
        inr.log.info("cells %s%s", ", ".join(cell.name for cell in cells), ", each echoed" if echo else "")
        if await table.round(cells, echo):
            failed.append("+".join(cell.name for cell in cells) + (" echoed" if echo else ""))
    assert not failed, f"{len(failed)} of {len(rounds)} rounds failed: {failed}"
    await inr.finish()


# ==============================================================================
# Tests
# ==============================================================================


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_decision_cells(dut):
    """Every cell of the decision table that no other top-level test drives, one at a time."""
    inr = Inr(dut)
    await inr.start()
    table = Table(inr, DIRECTED_SEED, first_gid=100)
    await run_cells(inr, table, [[cell] for cell in directed_cells()])


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_decision_timed_cells(dut):
    """Cells that wait for a retention time or a closed period, side by side."""
    inr = Inr(dut)
    await inr.start(timeout=TIMEOUT, retention=RETENTION)
    table = Table(inr, TIMED_SEED, first_gid=300)
    await run_cells(inr, table, [timed_cells()])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_decision_cells_mixed(dut):
    """Random cells on separate groups fired within four cycles, each packet sent twice every other round."""
    inr = Inr(dut)
    await inr.start()
    table = Table(inr, MIXED_SEED, first_gid=500)
    pool = mixed_cells()
    rounds = [table.rng.sample(pool, CELLS_PER_ROUND) for _ in range(MIXED_ROUNDS)]
    await run_cells(inr, table, rounds, echo_every=2)
