# ==============================================================================
# pipe_model.py : group and slot tables, one event at a time
# ==============================================================================

from collections import Counter, deque
from dataclasses import dataclass, field

# ==============================================================================
# Encodings
# ==============================================================================

CONTRIBUTION, RESULT, RETX_REQUEST, ABORT, NACK = 1, 2, 3, 4, 5
FP32, BF16, FP16, E4M3, E5M2, INT32 = range(6)
SUM, MIN, MAX = range(3)
NACK_NONE, NACK_NO_SLOT, NACK_WINDOW, NACK_STALE = range(4)
DROP, MERGE, STORE = range(3)
UP_PARTIAL, ROOT_MCAST, RESULT_MCAST, REPLAY, RESEND = range(5)
SLOT_POISON, SLOT_TRUNCATED = range(2)
TIMER_RETRY, TIMER_ABORT, TIMER_RETENTION, TIMER_GROUP = range(4)
CREATE, DESTROY, QUERY = 1, 2, 3
OK, EXISTS, CLOSING_STATUS, NO_QUOTA, NOT_FOUND, BAD_CONFIG = range(6)
FREE, ACTIVE, CLOSING = range(3)

HDR_TYPE, HDR_OPERATOR, HDR_MEMBERSHIP, COUNT_MISMATCH = 4, 5, 7, 8
STALE, TRUNCATED, POISON, ABORT_RECEIVED, ABORT_TIMEOUT, POISONED_RETAIN = 9, 10, 11, 12, 13, 14

IDLE, COLLECT, UPWAIT, RETAIN, ABORTED, RELEASED = range(6)
HOLDS_SLOT = (COLLECT, UPWAIT, RETAIN)
BUSY = (COLLECT, UPWAIT, RETAIN, ABORTED)

SLOTS = 512
WINDOW = 8
GEN_MODULO = 16
CTRL_QUEUE_DEPTH = 16
CTRL_ABORT_RESERVE = 4
RETRY_DEADLINES = 3

# The group deadline armed at the start of the closed period is told apart
# from the one armed at an abort or for an IDLE base entry by its sequence
# field
CLOSED_MARKER = 1
GROUP_MARKER = 0


def accumulation_type(dtype):
    return INT32 if dtype == INT32 else FP32


# ==============================================================================
# Tables
# ==============================================================================

@dataclass
class Entry:
    state: int = IDLE
    slot: int = 0
    below: bool = False


@dataclass
class Group:
    state: int = FREE
    closed: bool = False
    children: int = 0
    parent_port: int = 0
    up_rank: int = 0
    root: bool = False
    dtype: int = FP32
    op: int = SUM
    quota: int = 0
    own_left: int = 0
    shared_held: int = 0
    base: int = 0
    entries: list = field(default_factory=lambda: [Entry() for _ in range(WINDOW)])

    @property
    def child_count(self):
        return bin(self.children).count("1")

    def is_member(self, rank):
        return (self.children >> rank) & 1 == 1

    def base_entry(self):
        return self.entries[self.base % WINDOW]

    def base_forgotten(self):
        """IDLE base entry with an entry past it opened from below."""
        return self.base_entry().state == IDLE and any(entry.below for entry in self.entries)

    def down_rank(self):
        return 0 if self.root else self.up_rank


@dataclass
class Operation:
    group: int
    seq: int
    gen: int
    elem_count: int
    arrived: set = field(default_factory=set)
    data_complete: bool = False
    flags: int = 0
    poison: bool = False
    sends: int = 0
    detached: bool = False
    retries_left: int = 0

    def bitmap(self):
        return sum(1 << rank for rank in self.arrived)


@dataclass
class Outputs:
    dec: dict = None
    send: dict = None
    ctrl: list = field(default_factory=list)
    arm: dict = None
    fault: dict = None
    rsp: dict = None
    counts: Counter = field(default_factory=Counter)
    detach: int = None
    alloc: int = None


# ==============================================================================
# Model
# ==============================================================================

class PipeModel:
    """Group contexts, operations and slots as the Coonoor-INR Interface
    Specification describes them under Groups and Operations, changed by one
    event at a time in the order the pipeline takes them.

    Physical slot returns are not predicted. The testbench checks each one
    against the rules and then hands the slot back with free_returned().
    """

    def __init__(self, ctrl_room, retries=3):
        self.ctrl_room = ctrl_room
        self.retries = retries
        self.groups = {}
        self.ops = {}
        self.unreserved = SLOTS
        self.free_list = deque((slot, 0) for slot in range(SLOTS))
        self.owner = [(0, 0)] * SLOTS
        self.ctrl_sent = 0
        self.checks = deque()

    def group(self, gid):
        return self.groups.setdefault(gid, Group())

    # --------------------------------------------------------------------------
    # Window
    # --------------------------------------------------------------------------

    @staticmethod
    def classify(group, seq):
        distance = (seq - group.base) % 65536
        if distance < WINDOW:
            return "window", distance
        if distance >= 32768:
            return "older", distance
        return "past", distance

    def settle(self, gid, out):
        """Base advance and the start of the closed period."""
        group = self.group(gid)
        if group.state == FREE:
            return
        for _ in range(WINDOW):
            entry = group.entries[group.base % WINDOW]
            if entry.state != RELEASED:
                break
            entry.state = IDLE
            entry.below = False
            group.base = (group.base + 1) % 65536
        if group.state == CLOSING and not group.closed \
                and not any(entry.state in BUSY for entry in group.entries):
            group.closed = True
            out.arm = dict(kind=TIMER_GROUP, per_group=1, slot=0, gen=0, group=gid,
                           seq=CLOSED_MARKER, disarm=0)

    # --------------------------------------------------------------------------
    # Slots and quota
    # --------------------------------------------------------------------------

    def allocate(self, group):
        if group.own_left == 0 and self.unreserved == 0:
            return None
        if not self.free_list:
            return None
        slot, gen = self.free_list.popleft()
        if group.own_left:
            group.own_left -= 1
        else:
            group.shared_held += 1
            self.unreserved -= 1
        return slot, gen

    def detach(self, group, slot, out):
        self.ops[slot].detached = True
        if group.shared_held:
            group.shared_held -= 1
            self.unreserved += 1
        else:
            group.own_left += 1
        out.detach = slot

    def free_returned(self, slot):
        operation = self.ops.pop(slot)
        self.free_list.append((slot, (operation.gen + 1) % GEN_MODULO))

    # --------------------------------------------------------------------------
    # Control packets
    # --------------------------------------------------------------------------

    def emit(self, out, packet, abort):
        room = self.ctrl_room(self.ctrl_sent)
        need = 1 if abort else 1 + CTRL_ABORT_RESERVE
        if room >= need:
            self.ctrl_sent += 1
            out.ctrl.append(packet)
            if packet["opcode"] == NACK:
                out.counts[("", "nack_no_slot", "nack_window", "nack_stale")
                           [packet["nack_reason"]]] += 1
            if packet["opcode"] == RETX_REQUEST:
                out.counts["retx_request"] += 1
            return True
        out.counts["ctrl_dropped"] += 1
        return False

    @staticmethod
    def packet(group, gid, seq, opcode, down, rank, dest, multicast=0, reason=NACK_NONE):
        return dict(opcode=opcode, down=down, group=gid, seq=seq, dtype=group.dtype,
                    op=group.op, elem_count=0, rank=rank, nack_reason=reason, flags=0,
                    multicast=multicast, dest=dest)

    def reply(self, out, group, hdr, opcode, reason=NACK_NONE):
        """NACK or ABORT back to the sender of a packet."""
        if hdr["down"]:
            packet = self.packet(group, hdr["group"], hdr["seq"], opcode, 0, group.up_rank,
                                 group.parent_port, reason=reason)
        else:
            packet = self.packet(group, hdr["group"], hdr["seq"], opcode, 1, group.down_rank(),
                                 hdr["rank"], reason=reason)
        self.emit(out, packet, opcode == ABORT)

    def abort(self, out, gid, seq, up, fault_kind, rank=0):
        group = self.group(gid)
        entry = group.entries[seq % WINDOW]
        slot = 0
        if entry.state in HOLDS_SLOT:
            slot = entry.slot
            self.detach(group, slot, out)
        entry.state = ABORTED
        down = self.packet(group, gid, seq, ABORT, 1, group.down_rank(), group.children, 1)
        if up and not group.root:
            if self.emit(out, down, True):
                self.emit(out, self.packet(group, gid, seq, ABORT, 0, group.up_rank,
                                           group.parent_port), True)
            else:
                out.counts["ctrl_dropped"] += 1
        else:
            self.emit(out, down, True)
        out.fault = dict(kind=fault_kind, group=gid, seq=seq, slot=slot, rank=rank)
        out.arm = self.group_arm(gid)
        out.counts["aborted"] += 1

    def send(self, out, kind, slot, gid, seq, dtype, rank, dest, multicast=0, flags=0):
        group = self.group(gid)
        operation = self.ops[slot]
        operation.sends += 1
        out.send = dict(kind=kind, slot=slot, gen=operation.gen, group=gid, seq=seq, dtype=dtype,
                        op=group.op, elem_count=operation.elem_count, rank=rank,
                        multicast=multicast, dest=dest, flags=flags)

    @staticmethod
    def group_arm(gid):
        return dict(kind=TIMER_GROUP, per_group=1, slot=0, gen=0, group=gid, seq=GROUP_MARKER,
                    disarm=0)

    def opened_below(self, out, gid, distance, base_idle):
        """An entry past an IDLE base was opened by a child. The group deadline
        is armed, or, when the event already arms a retention deadline, armed
        by a check event that looks at the group again."""
        if distance == 0 or not base_idle:
            return
        if out.arm is None:
            out.arm = self.group_arm(gid)
        elif out.arm["kind"] != TIMER_GROUP:
            self.checks.append(gid)

    def check(self, gid):
        out = Outputs()
        group = self.group(gid)
        if group.state != FREE and not group.closed and group.base_forgotten():
            out.arm = self.group_arm(gid)
        self.settle(gid, out)
        return out

    def retention_arm(self, out, slot, gid, seq):
        out.arm = dict(kind=TIMER_RETENTION, per_group=0, slot=slot, gen=self.ops[slot].gen,
                       group=gid, seq=seq, disarm=0)

    # --------------------------------------------------------------------------
    # Headers
    # --------------------------------------------------------------------------

    def header(self, hdr):
        gid, seq, rank, opcode = hdr["group"], hdr["seq"], hdr["rank"], hdr["opcode"]
        group = self.group(gid)
        out = Outputs(dec=dict(action=DROP, slot=0, gen=0, child_count=0, dtype=0))

        def fault(kind, slot=0):
            out.fault = dict(kind=kind, group=gid, seq=seq, slot=slot, rank=rank)

        data = opcode in (CONTRIBUTION, RESULT)
        where, distance = self.classify(group, seq)
        entry = group.entries[seq % WINDOW]
        holds = where == "window" and entry.state in HOLDS_SLOT
        base_idle = group.base_entry().state == IDLE

        if group.state == FREE or (not hdr["down"] and not group.is_member(rank)) \
                or (hdr["down"] and group.root):
            fault(HDR_MEMBERSHIP)
            out.counts["membership"] += 1
            return out
        if data and hdr["dtype"] not in (group.dtype, accumulation_type(group.dtype)):
            fault(HDR_TYPE)
            out.counts["dtype"] += 1
            return out
        if data and hdr["op"] != group.op:
            fault(HDR_OPERATOR)
            out.counts["op"] += 1
            return out
        if data and holds and hdr["elem_count"] != self.ops[entry.slot].elem_count:
            fault(COUNT_MISMATCH)
            out.counts["count_mismatch"] += 1
            return out

        if group.state == CLOSING and group.closed:
            self.reply(out, group, hdr, NACK, NACK_STALE)
            fault(STALE)
            return out

        state = entry.state if where == "window" else None
        operation = self.ops[entry.slot] if holds else None

        if opcode == CONTRIBUTION:
            if hdr["down"]:
                out.counts["unexpected"] += 1
            elif where == "older":
                self.reply(out, group, hdr, NACK, NACK_STALE)
                fault(STALE)
            elif where == "past":
                self.reply(out, group, hdr, NACK, NACK_WINDOW)
            elif state == IDLE:
                if group.state == CLOSING:
                    self.reply(out, group, hdr, NACK, NACK_STALE)
                    fault(STALE)
                else:
                    taken = self.allocate(group)
                    if taken is None:
                        self.reply(out, group, hdr, NACK, NACK_NO_SLOT)
                    else:
                        slot, gen = taken
                        budget = min(self.retries, RETRY_DEADLINES)
                        self.ops[slot] = Operation(gid, seq, gen, hdr["elem_count"],
                                                   retries_left=budget)
                        self.owner[slot] = (gid, seq)
                        entry.state, entry.slot, entry.below = COLLECT, slot, True
                        out.alloc = slot
                        out.arm = dict(kind=TIMER_RETRY if budget else TIMER_ABORT, per_group=0,
                                       slot=slot, gen=gen, group=gid, seq=seq, disarm=0)
                        self.accept(out, group, hdr)
                        self.opened_below(out, gid, distance, base_idle)
            elif state == COLLECT:
                if rank in operation.arrived:
                    out.counts["duplicate"] += 1
                else:
                    self.accept(out, group, hdr)
            elif state == UPWAIT:
                out.counts["duplicate"] += 1
            elif state == RETAIN:
                if not operation.data_complete:
                    out.counts["duplicate"] += 1
                elif operation.poison:
                    self.reply(out, group, hdr, ABORT)
                    fault(POISONED_RETAIN, entry.slot)
                else:
                    self.send(out, REPLAY, entry.slot, gid, seq, group.dtype, group.down_rank(),
                              rank, flags=operation.flags)
                    out.counts["replay"] += 1
            elif state == ABORTED:
                self.reply(out, group, hdr, ABORT)
            else:
                self.reply(out, group, hdr, NACK, NACK_STALE)
                fault(STALE)

        elif opcode == RESULT:
            if hdr["down"] and state == UPWAIT:
                slot = entry.slot
                out.dec = dict(action=STORE, slot=slot, gen=operation.gen,
                               child_count=group.child_count, dtype=group.dtype)
                entry.state = RETAIN
                operation.flags = hdr["flags"]
                operation.data_complete = False
                self.send(out, RESULT_MCAST, slot, gid, seq, group.dtype, group.down_rank(),
                          group.children, 1, hdr["flags"])
                self.retention_arm(out, slot, gid, seq)
            else:
                out.counts["unexpected"] += 1

        elif opcode == RETX_REQUEST:
            if not hdr["down"]:
                out.counts["unexpected"] += 1
            elif state == UPWAIT and operation.data_complete:
                self.resend(out, group, entry.slot, gid, seq)
            elif state == IDLE:
                self.emit(out, self.packet(group, gid, seq, RETX_REQUEST, 1, group.down_rank(),
                                           group.children, 1), False)
            else:
                out.counts["unexpected"] += 1

        elif opcode == NACK:
            if hdr["down"] and state == UPWAIT:
                if hdr["nack_reason"] == NACK_STALE:
                    self.abort(out, gid, seq, False, ABORT_RECEIVED, rank)
            else:
                out.counts["unexpected"] += 1

        elif opcode == ABORT:
            if state in (IDLE, COLLECT, UPWAIT):
                self.abort(out, gid, seq, not hdr["down"], ABORT_RECEIVED, rank)
                if state == IDLE and not hdr["down"]:
                    entry.below = True
            else:
                out.counts["unexpected"] += 1

        else:
            out.counts["unexpected"] += 1

        self.settle(gid, out)
        return out

    def resend(self, out, group, slot, gid, seq):
        self.send(out, RESEND, slot, gid, seq, accumulation_type(group.dtype), group.up_rank,
                  group.parent_port)
        out.counts["resend"] += 1

    def accept(self, out, group, hdr):
        gid, seq = hdr["group"], hdr["seq"]
        entry = group.entries[seq % WINDOW]
        operation = self.ops[entry.slot]
        operation.arrived.add(hdr["rank"])
        out.dec = dict(action=MERGE, slot=entry.slot, gen=operation.gen,
                       child_count=group.child_count, dtype=group.dtype)
        if len(operation.arrived) != group.child_count:
            return

        operation.data_complete = False
        if group.root:
            entry.state = RETAIN
            self.send(out, ROOT_MCAST, entry.slot, gid, seq, group.dtype, 0, group.children, 1)
            self.retention_arm(out, entry.slot, gid, seq)
        else:
            entry.state = UPWAIT
            self.send(out, UP_PARTIAL, entry.slot, gid, seq, accumulation_type(group.dtype),
                      group.up_rank, group.parent_port)

        # Operation s - 4, if still inside the window. An IDLE s - 4 goes as
        # well, because every child has closed it.
        distance = (seq - group.base) % 65536
        if distance >= WINDOW // 2:
            older = group.entries[(seq - WINDOW // 2) % WINDOW]
            if older.state == RETAIN:
                older.state = RELEASED
                self.detach(group, older.slot, out)
            elif older.state in (ABORTED, IDLE):
                older.state = RELEASED

    # --------------------------------------------------------------------------
    # Send-done, slot events and timers
    # --------------------------------------------------------------------------

    def entry_of(self, gid, seq, slot, gen):
        """The window entry that still holds this slot and generation."""
        group = self.group(gid)
        if group.state == FREE or self.classify(group, seq)[0] != "window":
            return None
        entry = group.entries[seq % WINDOW]
        if entry.state not in HOLDS_SLOT or entry.slot != slot:
            return None
        if self.ops[slot].gen != gen:
            return None
        return entry

    def done(self, done):
        out = Outputs()
        slot = done["slot"]
        operation = self.ops[slot]
        assert operation.sends > 0, f"send-done for slot {slot} with no send outstanding"
        operation.sends -= 1
        entry = self.entry_of(done["group"], done["seq"], slot, done["gen"])
        wanted = RETAIN if done["kind"] in (ROOT_MCAST, RESULT_MCAST) else UPWAIT
        if entry is not None and done["kind"] in (UP_PARTIAL, ROOT_MCAST, RESULT_MCAST) \
                and entry.state == wanted:
            if done["poisoned"]:
                self.abort(out, done["group"], done["seq"], entry.state != RETAIN, POISON)
            elif done["sent"]:
                operation.data_complete = True
                if done["kind"] == ROOT_MCAST:
                    operation.flags = done["flags"]
        self.settle(done["group"], out)
        return out

    def slot_event(self, event):
        out = Outputs()
        entry = self.entry_of(event["group"], event["seq"], event["slot"], event["gen"])
        if entry is not None:
            if entry.state == RETAIN:
                if event["kind"] == SLOT_TRUNCATED:
                    out.fault = dict(kind=TRUNCATED, group=event["group"], seq=event["seq"],
                                     slot=event["slot"], rank=0)
                else:
                    self.ops[event["slot"]].poison = True
            else:
                kind = TRUNCATED if event["kind"] == SLOT_TRUNCATED else POISON
                self.abort(out, event["group"], event["seq"], True, kind)
        self.settle(event["group"], out)
        return out

    def timer(self, event):
        out = Outputs()
        gid = event["group"]
        group = self.group(gid)
        if event["kind"] == TIMER_RETENTION:
            entry = self.entry_of(gid, event["seq"], event["slot"], event["gen"])
            if entry is not None and entry.state == RETAIN:
                entry.state = RELEASED
                self.detach(group, entry.slot, out)
        elif event["kind"] in (TIMER_RETRY, TIMER_ABORT):
            self.deadline(out, group, event)
        elif event["kind"] == TIMER_GROUP and group.state != FREE:
            if event["seq"] == CLOSED_MARKER:
                if group.state == CLOSING and group.closed:
                    group.state = FREE
                    self.unreserved += group.quota
            else:
                forgotten = group.base_forgotten()
                for entry in group.entries:
                    if entry.state == ABORTED:
                        entry.state = RELEASED
                if forgotten:
                    group.base_entry().state = RELEASED
        self.settle(gid, out)
        return out

    def deadline(self, out, group, event):
        """Retry and abort deadlines of an open operation. A retry in UPWAIT
        before data complete leaves the budget as it was."""
        gid, seq, slot = event["group"], event["seq"], event["slot"]
        entry = self.entry_of(gid, seq, slot, event["gen"])
        if entry is None or entry.state not in (COLLECT, UPWAIT):
            return
        operation = self.ops[slot]
        if event["kind"] == TIMER_ABORT:
            self.abort(out, gid, seq, True, ABORT_TIMEOUT)
        elif operation.retries_left == 0:
            return
        elif entry.state == COLLECT:
            operation.retries_left -= 1
            missing = group.children & ~operation.bitmap()
            self.emit(out, self.packet(group, gid, seq, RETX_REQUEST, 1, group.down_rank(),
                                       missing, 1), False)
        elif operation.data_complete:
            operation.retries_left -= 1
            self.resend(out, group, slot, gid, seq)

    # --------------------------------------------------------------------------
    # Commands
    # --------------------------------------------------------------------------

    def command(self, cmd):
        out = Outputs()
        gid = cmd["group"]
        group = self.group(gid)
        status = OK
        if cmd["kind"] == CREATE:
            if group.state == ACTIVE:
                status = EXISTS
            elif group.state == CLOSING:
                status = CLOSING_STATUS
            elif cmd["children"] == 0 or cmd["dtype"] > 5 or cmd["op"] > 2:
                status = BAD_CONFIG
            elif cmd["quota"] > self.unreserved:
                status = NO_QUOTA
            else:
                group = self.groups[gid] = Group(
                    state=ACTIVE, children=cmd["children"], parent_port=cmd["parent_port"],
                    up_rank=cmd["up_rank"], root=bool(cmd["root"]), dtype=cmd["dtype"],
                    op=cmd["op"], quota=cmd["quota"], own_left=cmd["quota"])
                self.unreserved -= cmd["quota"]
        elif cmd["kind"] == DESTROY:
            if group.state == ACTIVE:
                group.state = CLOSING
            elif group.state == CLOSING:
                status = CLOSING_STATUS
            else:
                status = NOT_FOUND
        self.settle(gid, out)
        out.rsp = dict(status=status, state=group.state)
        return out
