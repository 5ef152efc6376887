# ==============================================================================
# retx_model.py : reference model of the slot and group deadlines
# ==============================================================================

from dataclasses import dataclass, field

TIMER_RETRY = 0
TIMER_ABORT = 1
TIMER_RETENTION = 2
TIMER_GROUP = 3

SLOT_PERIOD = 512
GROUP_PERIOD = 1024
EVENT_LATENCY = 2
MAX_DELAY = (1 << 31) - 1

# A retry deadline re-arms this many times, and its next firing is the abort
RETRY_DEADLINES = 3

# Lateness added by each cycle in which the output is held or carries an
# event of the other wheel, one rewind of the waiting wheel
BUSY_COST = 3

# An event that becomes valid up to this many cycles after an arm or disarm
# of its entry may still belong to the deadline that was replaced
RACE_CYCLES = 1

ARM_FIELDS = (("kind", 3), ("per_group", 1), ("slot", 9), ("gen", 4), ("group", 10), ("seq", 16),
              ("disarm", 1))
EVENT_FIELDS = (("kind", 3), ("slot", 9), ("gen", 4), ("group", 10), ("seq", 16))


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def period_of(per_group):
    return GROUP_PERIOD if per_group else SLOT_PERIOD


def delay_of(kind, timeout, retention):
    """Delay of a deadline in cycles, saturated below 2^31."""
    if kind == TIMER_RETRY:
        value = timeout
    elif kind == TIMER_ABORT:
        value = 4 * timeout
    else:
        value = retention
    return min(value, MAX_DELAY)


@dataclass
class Deadline:
    kind: int
    per_group: bool
    address: int
    tags: dict
    armed_at: int
    nominal: int
    fired: int = 0

    def final(self):
        return self.kind != TIMER_RETRY or self.fired == RETRY_DEADLINES

    def event(self):
        if self.per_group:
            return {"kind": self.kind, "slot": 0, "gen": 0, "group": self.address, **self.tags}
        kind = TIMER_ABORT if self.kind == TIMER_RETRY and self.final() else self.kind
        return {"kind": kind, "slot": self.address, **self.tags}

    def window(self):
        """Cycles in which the event may become valid while the output is free.

        The event is due no later than the nominal deadline, and at most one
        visit period before it.
        """
        return self.nominal - period_of(self.per_group), self.nominal

    def lead(self):
        """First cycle in which the wheel may find the deadline due."""
        return self.nominal - period_of(self.per_group) - EVENT_LATENCY


@dataclass
class Ghost:
    deadline: Deadline
    replaced_at: int


@dataclass
class TimerModel:
    timeout: int = 4096
    retention: int = 16384
    entries: dict = field(default_factory=dict)
    ghosts: list = field(default_factory=list)
    fired: list = field(default_factory=list)
    matched: str = None
    history: dict = field(default_factory=dict)

    def arm(self, cycle, arm):
        """Apply an arm or disarm presented in this cycle."""
        per_group = bool(arm["per_group"])
        address = arm["group"] if per_group else arm["slot"]
        key = (per_group, address)
        self.history.setdefault(key, []).append((cycle, "disarm" if arm["disarm"] else "arm"))
        old = self.entries.pop(key, None)
        if old is not None:
            self.ghosts.append(Ghost(old, cycle))
        if arm["disarm"]:
            return
        tags = {"seq": arm["seq"]} if per_group else {"gen": arm["gen"], "group": arm["group"], "seq": arm["seq"]}
        nominal = cycle + delay_of(arm["kind"], self.timeout, self.retention)
        self.entries[key] = Deadline(arm["kind"], per_group, address, tags, cycle, nominal)

    def fire(self, cycle, event, busy):
        """Match an event that became valid in this cycle. Returns an error or None.

        busy(per_group, first, end) counts the cycles from first up to end in
        which the output held that wheel back.
        """
        self.ghosts = [g for g in self.ghosts if cycle <= g.replaced_at + RACE_CYCLES]
        per_group = event["kind"] == TIMER_GROUP
        address = event["group"] if per_group else event["slot"]
        key = (per_group, address)
        current = self.entries.get(key)
        self.matched = None

        # A replaced deadline inside the race window is tried first, because
        # the new one cannot have been visited yet
        for ghost in self.ghosts:
            deadline = ghost.deadline
            if (deadline.per_group, deadline.address) == key and deadline.event() == event:
                if self.check_window(cycle, deadline, busy) is None:
                    self.ghosts.remove(ghost)
                    self.matched = "ghost"
                    return None
        if current is not None and current.event() == event:
            error = self.check_window(cycle, current, busy)
            if error:
                return error
            self.matched = "current"
            self.fired.append((cycle, current.nominal, per_group))
            if current.final():
                del self.entries[key]
            else:
                current.fired += 1
                current.nominal += min(self.timeout, MAX_DELAY)
            return None
        recent = self.history.get(key, [])[-6:]
        return f"cycle {cycle}: event {event} matches no armed deadline, last arms {recent}"

    @staticmethod
    def allowance(deadline, busy, end):
        return BUSY_COST * busy(deadline.per_group, deadline.lead(), end)

    @classmethod
    def check_window(cls, cycle, deadline, busy):
        earliest, latest = deadline.window()
        if cycle < earliest:
            return f"cycle {cycle}: {deadline} fired before {earliest}"
        allowance = cls.allowance(deadline, busy, cycle)
        if cycle > latest + allowance:
            return f"cycle {cycle}: {deadline} fired after {latest} + {allowance}"
        return None

    def overdue(self, cycle, busy):
        """Deadlines still waiting at the end of this cycle that were due by now.

        A rewind caused in this cycle is already counted, so an entry that
        waits beyond that is late.
        """
        return [d for d in self.entries.values()
                if cycle > d.window()[1] + self.allowance(d, busy, cycle + 1)]
