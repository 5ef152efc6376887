# ==============================================================================
# pipe_env.py : drivers, egress and ingress models and scoreboard
# ==============================================================================

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

import pipe_fields as f
import pipe_model as m

PORTS = 4
BANKS = 4
FLIGHT = 6

# Cycles from the grant of an event to the first cycle its group check can
# be granted
CHECK_DELAY = FLIGHT + 1


def slice_of(port):
    """Ingress of a switch port."""
    return port // 16


class PipeBench:
    """Drives the three pipeline units cycle by cycle.

    Inputs are set after a falling edge. At ReadOnly of the same time step
    the handshakes that the next rising edge will take are visible, so each
    grant is fed to the model in pipeline order and each output is checked
    in the cycle it is presented.
    """

    def __init__(self, dut, seed, drain="fast"):
        self.dut = dut
        self.rng = random.Random(seed)
        self.drain = drain
        self.cycle = 0
        self.errors = []
        self.running = False
        self.driven = {}
        self.reset_left = 0
        self.after_reset = None
        self.in_reset = False
        self.was_in_reset = False
        self.reset_cycle = 0
        self.reset_rng = random.Random(f"reset {seed}")
        self.reset_exits = []
        self.dut_counts = Counter()
        self.retries = 3
        self.clear()

        # Hooks and logs
        self.done_policy = self.default_done
        self.deliver_delay = (2, 12)
        self.trunc_next = {}
        self.stale_owner_lookups = 0
        self.decisions = []
        self.sends = []
        self.ctrl_log = []
        self.faults = []
        self.responses = []
        self.returns = []
        self.bank_frees = []
        self.arm_log = []

    def clear(self):
        """Tables, queues and expected outputs, as after a reset."""
        self.model = m.PipeModel(self.ctrl_room, self.retries)
        self.model_counts = Counter(self.dut_counts)

        # Driver queues
        self.hdr_queue = [deque() for _ in range(PORTS)]
        self.trunc_queue = [deque() for _ in range(PORTS)]
        self.done_queue = deque()
        self.timer_queue = deque()
        self.cmd_queue = deque()
        self.poison_due = []
        self.delivery_due = [deque() for _ in range(PORTS)]
        self.done_due = []
        self.ctrl_level = 0

        # Events that the context unit has taken into its buffers and not
        # granted yet. They stay at the head of their queues until the grant.
        self.hdr_handed = [0] * PORTS
        self.handed = dict(done=0, timer=0, cmd=0)
        self.owned_held = deque()

        # Expected outputs
        self.expect_dec = [deque() for _ in range(PORTS)]
        self.expect_send = deque()
        self.expect_ctrl = deque()
        self.expect_arm = deque()
        self.expect_fault = deque()
        self.expect_rsp = deque()

        # Slot return bookkeeping
        self.released_count = [0] * PORTS
        self.delivered_count = [0] * PORTS
        self.detach_snapshot = {}
        self.bank_freed = set()
        self.disarm_pending = {}
        self.merged = set()
        self.retention_armed = {}
        self.deadline_armed = {}
        self.group_armed = {}
        self.trunc_next = {}
        self.last_hdr_port = PORTS - 1
        self.check_due = deque()

        # Owner table writes by cycle, truncation lookups by issue cycle,
        # poison events by the cycle they were driven, and the owner lookup's
        # output
        self.owner_writes = {}
        self.trunc_lookups = deque()
        self.poison_driven = {}
        self.owned_shown = None
        self.owned_moved = -1

    # ==========================================================================
    # Setup
    # ==========================================================================

    async def start(self, reset_cycles=4):
        dut = self.dut
        # Reset goes low before the first evaluation, because from a random
        # start Verilator can see a rising clock edge at time 0
        dut.i_rst_n.set(Immediate(0))
        Clock(dut.i_clk, 2, unit="ns").start()
        self.idle_inputs()
        dut.i_rst_n.value = 0
        self.reset_left = reset_cycles
        self.running = True
        cocotb.start_soon(self.run())
        await self.until(lambda: self.reset_left == 0)
        await self.wait_init()

    async def reset(self, cycles, then=None):
        """Reset in mid-traffic. Everything in flight is lost. then() queues
        stimulus that is presented from the first cycle after reset."""
        self.after_reset = then
        self.reset_left = cycles
        await self.until(lambda: self.reset_left == 0)

    async def wait_init(self):
        dut = self.dut
        for _ in range(3000):
            await FallingEdge(dut.i_clk)
            if int(dut.o_ctx_init_done.value) and int(dut.o_slot_init_done.value) \
                    and int(dut.o_track_init_done.value):
                return
        raise AssertionError("initialization sweep did not finish")

    def idle_inputs(self):
        dut = self.dut
        self.driven = {}
        dut.i_hdr_valid.value = 0
        dut.i_hdr.value = 0
        dut.i_delivered.value = 0
        dut.i_trunc_valid.value = 0
        dut.i_trunc.value = 0
        dut.i_poison_valid.value = 0
        dut.i_poison.value = 0
        dut.i_ctrl_free.value = m.CTRL_QUEUE_DEPTH - self.ctrl_level
        dut.i_done_valid.value = 0
        dut.i_done.value = 0
        dut.i_timer_valid.value = 0
        dut.i_timer.value = 0
        dut.i_cmd_valid.value = 0
        dut.i_cmd.value = 0
        dut.i_retries.value = self.retries

    # ==========================================================================
    # Cycle loop
    # ==========================================================================

    async def run(self):
        while self.running:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.observe()

    def put(self, name, value):
        """Write an input only when it changes, to keep the loop fast."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    def drive(self):
        if self.reset_left:
            self.reset_left -= 1
            self.reset_cycle += 1
            self.in_reset = True
            self.clear()
            self.offer_in_reset()
            self.put("i_rst_n", 0)
            if self.reset_left == 0 and self.after_reset is not None:
                self.after_reset()
            return
        if self.in_reset:
            self.idle_inputs()
        self.in_reset = False
        self.reset_cycle = 0
        self.put("i_rst_n", 1)

        # Each input shows the first event that the context unit has not taken
        shown = [queue[handed] if len(queue) > handed else None
                 for queue, handed in zip(self.hdr_queue, self.hdr_handed)]
        heads = tuple(None if event is None else id(event) for event in shown)
        if heads != self.driven.get("hdr_heads"):
            self.driven["hdr_heads"] = heads
            self.put("i_hdr_valid", sum(1 << port for port in range(PORTS)
                                        if shown[port] is not None))
            self.put("i_hdr", f.pack_array(f.HDR, [{} if event is None else event
                                                   for event in shown]))

        heads = tuple(id(queue[0]) if queue else None for queue in self.trunc_queue)
        if heads != self.driven.get("trunc_heads"):
            self.driven["trunc_heads"] = heads
            self.put("i_trunc_valid", sum(1 << port for port in range(PORTS)
                                          if self.trunc_queue[port]))
            self.put("i_trunc", f.pack_array(f.SLOT_EVT, [queue[0] if queue else {}
                                                          for queue in self.trunc_queue]))

        valid = 0
        if self.poison_due:
            events = [{} for _ in range(BANKS)]
            for item in [item for item in self.poison_due if item[0] <= self.cycle]:
                _, bank, event = item
                if not (valid >> bank) & 1:
                    valid |= 1 << bank
                    events[bank] = event
                    self.poison_due.remove(item)
                    key = (event["slot"], event["gen"])
                    self.poison_driven.setdefault(key, deque()).append(self.cycle)
            if valid:
                self.put("i_poison", f.pack_array(f.SLOT_EVT, events))
        self.put("i_poison_valid", valid)

        pulses = 0
        for port in range(PORTS):
            if self.delivery_due[port] and self.delivery_due[port][0] <= self.cycle:
                self.delivery_due[port].popleft()
                pulses |= 1 << port
                self.delivered_count[port] += 1
        self.put("i_delivered", pulses)

        if self.done_due:
            for item in sorted([item for item in self.done_due if item[0] <= self.cycle],
                               key=lambda item: item[0]):
                self.done_due.remove(item)
                self.done_queue.append(item[1])
        for name, queue, layout in (("done", self.done_queue, f.SEND_DONE),
                                    ("timer", self.timer_queue, f.TIMER_EVT),
                                    ("cmd", self.cmd_queue, f.CMD)):
            handed = self.handed[name]
            event = queue[handed] if len(queue) > handed else None
            head = None if event is None else id(event)
            if head != self.driven.get(name + "_head"):
                self.driven[name + "_head"] = head
                self.put(f"i_{name}_valid", int(event is not None))
                self.put(f"i_{name}", 0 if event is None else layout.pack(**event))

        # The egress drains, then reports its room registered
        if self.drain == "fast" and self.ctrl_level:
            self.ctrl_level -= 1
        self.put("i_ctrl_free", m.CTRL_QUEUE_DEPTH - self.ctrl_level)

    def offer_in_reset(self):
        """Every input offers a transfer in each cycle of reset. None of them
        is in the model, so one that is taken shows up after reset too."""
        rng = self.reset_rng
        group = lambda: dict(group=rng.randrange(1024), seq=rng.randrange(65536))
        slot = lambda: dict(slot=rng.randrange(m.SLOTS), gen=rng.randrange(2))
        headers = [dict(opcode=rng.randint(m.CONTRIBUTION, m.NACK), down=rng.randrange(2),
                        dtype=rng.randrange(6), op=rng.randrange(3), rank=rng.randrange(64),
                        elem_count=64, **group()) for _ in range(PORTS)]
        self.put("i_hdr_valid", (1 << PORTS) - 1)
        self.put("i_hdr", f.pack_array(f.HDR, headers))
        self.put("i_trunc_valid", (1 << PORTS) - 1)
        self.put("i_trunc", f.pack_array(f.SLOT_EVT, [dict(kind=m.SLOT_TRUNCATED, **slot())
                                                      for _ in range(PORTS)]))
        self.put("i_poison_valid", (1 << BANKS) - 1)
        self.put("i_poison", f.pack_array(f.SLOT_EVT, [dict(kind=m.SLOT_POISON, **slot())
                                                       for _ in range(BANKS)]))
        self.put("i_delivered", rng.randrange(1 << PORTS))
        self.put("i_done_valid", 1)
        self.put("i_done", f.SEND_DONE.pack(kind=rng.randrange(5), sent=1, **slot(), **group()))
        self.put("i_timer_valid", 1)
        self.put("i_timer", f.TIMER_EVT.pack(kind=rng.randrange(4), **slot(), **group()))
        self.put("i_cmd_valid", 1)
        self.put("i_cmd", f.CMD.pack(kind=rng.randint(m.CREATE, m.QUERY),
                                     group=rng.randrange(1024), children=rng.getrandbits(64) | 1,
                                     parent_port=rng.randrange(64), up_rank=rng.randrange(64),
                                     root=rng.randrange(2), dtype=rng.randrange(6),
                                     op=rng.randrange(3), quota=rng.randrange(8)))
        self.put("i_ctrl_free", m.CTRL_QUEUE_DEPTH)

    def error(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error(f"cycle {self.cycle}: {message}")

    # ==========================================================================
    # Grants, fed to the model in pipeline order
    # ==========================================================================

    def observe(self):
        dut = self.dut
        value = lambda signal: signal.value.to_unsigned()

        # Nothing leaves the units in reset, and nothing enters during the sweep
        if self.in_reset:
            self.check_in_reset()
            self.was_in_reset = True
            return
        if self.was_in_reset:
            self.reset_exits.append(dict(cycle=self.cycle, hdr_valid=value(dut.i_hdr_valid),
                                         cmd_valid=int(dut.i_cmd_valid.value)))
        self.was_in_reset = False
        init_done = int(dut.o_ctx_init_done.value)

        driven = self.driven
        release = int(dut.o_release_grant.value)
        check = int(dut.o_check_grant.value)
        done = int(dut.o_done_grant.value)
        owned = int(dut.o_owned_grant.value)
        timer = int(dut.o_timer_grant.value)
        cmd = int(dut.o_cmd_grant.value)
        hdr_grant = value(dut.o_hdr_grant)
        grants = release + check + done + owned + timer + cmd + bin(hdr_grant).count("1")
        if grants > 1:
            self.error("more than one grant")

        # Every source reaches the arbiter through a one-entry buffer, whose
        # ready is high after the sweep while it is empty. The arbiter sees the
        # buffered event or, with the buffer empty, the input.
        owned_input = int(dut.o_owned_evt_valid.value)
        if owned_input and self.owned_shown is None:
            self.owned_shown = self.cycle
        held = dict(self.handed, owned=len(self.owned_held))
        inputs = dict(done=driven.get("i_done_valid", 0), timer=driven.get("i_timer_valid", 0),
                      cmd=driven.get("i_cmd_valid", 0), owned=owned_input)
        readies = dict(done=int(dut.o_done_ready.value), timer=int(dut.o_timer_ready.value),
                       cmd=int(dut.o_cmd_ready.value), owned=int(dut.o_owned_evt_ready.value))
        hdr_input = driven.get("i_hdr_valid", 0)
        hdr_ready = value(dut.o_hdr_ready)
        for port in range(PORTS):
            held[f"hdr{port}"] = self.hdr_handed[port]
            inputs[f"hdr{port}"] = (hdr_input >> port) & 1
            readies[f"hdr{port}"] = (hdr_ready >> port) & 1
        offered = {}
        taken = {}
        for name in held:
            if readies[name] != int(bool(init_done and not held[name])):
                self.error(f"{name} ready {readies[name]} with {held[name]} events buffered")
            offered[name] = int(bool(held[name] or inputs[name] and init_done))
            taken[name] = int(bool(inputs[name] and readies[name]))
        done_valid = offered["done"]
        owned_valid = offered["owned"]
        timer_valid = offered["timer"]
        cmd_valid = offered["cmd"]
        hdr_valid = sum(offered[f"hdr{port}"] << port for port in range(PORTS))

        # Fixed priority. Retry and abort timers may wait for room.
        timer_due = timer_valid and (timer or self.timer_queue[0]["kind"] in
                                     (m.TIMER_RETENTION, m.TIMER_GROUP))
        if not init_done:
            if grants:
                self.error("grant during the initialization sweep")
        elif release:
            pass
        elif check:
            if not self.model.checks:
                self.error("group check granted with none owed")
        elif self.check_due and self.check_due[0] <= self.cycle:
            self.error("group check owed but not granted")
        else:
            if done_valid:
                expected = "done"
            elif owned_valid:
                expected = "slot event"
            elif timer_due:
                expected = "timer"
            elif cmd_valid:
                expected = "command"
            elif hdr_valid:
                expected = "header"
            else:
                expected = "none"
            granted = "done" if done else "slot event" if owned else "timer" if timer \
                else "command" if cmd else "header" if hdr_grant else "none"
            if granted != expected:
                self.error(f"granted {granted}, expected {expected}")

        # Events taken into the buffers. A slot event is checked against the
        # owner table as it leaves the slot unit.
        for name in self.handed:
            self.handed[name] += taken[name]
        for port in range(PORTS):
            self.hdr_handed[port] += taken[f"hdr{port}"]
        if taken["owned"]:
            event = f.OWNED_EVT.unpack(value(dut.o_owned_evt))
            if event["kind"] == m.SLOT_TRUNCATED:
                owners = [self.truncation_owner(event)]
            else:
                owners = self.poison_owners(event)
            owner = (event["group"], event["seq"])
            if owner not in owners:
                self.error(f"owner lookup {event} against {' or '.join(map(str, owners))}")
            self.owned_held.append((event, owner in owners))

            # The next lookup result moves to the output in the cycle of a handshake
            self.owned_moved = self.owned_shown - 1
            self.owned_shown = None

        if check and self.model.checks:
            gid = self.model.checks.popleft()
            self.check_due.popleft()
            if value(dut.o_check_group) != gid:
                self.error(f"group check for {value(dut.o_check_group)}, expected {gid}")
            self.apply(self.model.check(gid))
        elif done and self.take("done"):
            event = self.done_queue.popleft()
            self.apply(self.model.done(event))
        elif owned:
            if not self.owned_held:
                self.error("slot event granted with none taken")
            else:
                event, known = self.owned_held.popleft()
                if known and (event["group"], event["seq"]) != self.model.owner[event["slot"]]:
                    self.stale_owner_lookups += 1
                self.apply(self.model.slot_event(event))
        elif timer and self.take("timer"):
            event = self.timer_queue.popleft()
            self.apply(self.model.timer(event))
        elif cmd and self.take("cmd"):
            event = self.cmd_queue.popleft()
            self.apply(self.model.command(event))
        elif hdr_grant:
            port = hdr_grant.bit_length() - 1
            if hdr_grant != 1 << port or not (hdr_valid >> port) & 1:
                self.error(f"header grant {hdr_grant:04b} with valid {hdr_valid:04b}")
            elif not self.hdr_handed[port]:
                self.error(f"header of ingress {port} granted with none taken")
            else:
                self.hdr_handed[port] -= 1
                event = self.hdr_queue[port].popleft()
                self.check_round_robin(port, hdr_valid)
                out = self.model.header(event)
                out.dec["port"] = port
                self.apply(out, port)

        # A check enters its queue when the event that owes it is written back
        self.owe_checks()

        if driven.get("i_trunc_valid", 0):
            ready = value(dut.o_trunc_ready)
            for port in range(PORTS):
                if self.trunc_queue[port] and (ready >> port) & 1:
                    self.trunc_lookups.append((self.cycle, self.trunc_queue[port].popleft()))

        self.check_outputs()

        # A bench that swaps in another outcome of a decision may owe more
        self.owe_checks()

    def take(self, name):
        """A grant of a buffered event, which must have been taken first."""
        if not self.handed[name]:
            self.error(f"{name} granted with none taken")
            return False
        self.handed[name] -= 1
        return True

    def check_in_reset(self):
        """Every input is offered in reset, so a high ready is a transfer taken."""
        # The units show their registered handshakes in the first cycle of
        # reset, and what they take then is cleared at its end, which the
        # model compare after reset checks
        if self.reset_cycle < 2:
            return
        for name in ("o_dec_valid", "o_send_valid", "o_ctrl_valid", "o_arm_valid",
                     "o_fault_valid", "o_cmd_rsp_valid", "o_free_valid", "o_count",
                     "o_hdr_ready", "o_done_ready", "o_timer_ready", "o_cmd_ready",
                     "o_trunc_ready", "o_owned_evt_valid", "o_owned_evt_ready"):
            text = str(getattr(self.dut, name).value)
            if "x" in text.lower() or int(text, 2):
                self.error(f"{name} {text} in cycle {self.reset_cycle} of reset")

    def owe_checks(self):
        while len(self.check_due) < len(self.model.checks):
            self.check_due.append(self.cycle + CHECK_DELAY)
        while len(self.check_due) > len(self.model.checks):
            self.check_due.pop()

    def owner_at(self, slot, cycle):
        """Owner of a slot as the table holds it for a lookup in this cycle.
        An allocation writes the table in its write-back cycle, and a lookup
        in that cycle sees the new owner."""
        owner, written = (0, 0), -1
        for write_cycle, new_owner in self.owner_writes.get(slot, ()):
            if written < write_cycle <= cycle:
                owner, written = new_owner, write_cycle
        return owner

    def owners_between(self, slot, first, last):
        """Owners that a lookup in any cycle from first to last could see."""
        owners = [self.owner_at(slot, first)]
        for write_cycle, owner in self.owner_writes.get(slot, ()):
            if first < write_cycle <= last and owner not in owners:
                owners.append(owner)
        return owners

    def poison_owners(self, event):
        """Poison events have no handshake, so the cycle of their lookup is
        bounded instead. It comes after the cycle the event was driven, no
        earlier than the cycle in which the result ahead of it moved to the
        output, and at least two cycles before its own result is shown."""
        driven = self.poison_driven.get((event["slot"], event["gen"]))
        if not driven:
            self.error(f"poison event {event} that was never driven")
            return []

        # Events of one slot and generation merge, and the entries they leave
        # behind only widen the bound of a later event
        first = max(driven.popleft() + 1, self.owned_moved)
        last = self.owned_shown - 2
        if last < first:
            self.error(f"poison event {event} shown in cycle {self.owned_shown}, before it "
                       f"could have been looked up")
            return []
        return self.owners_between(event["slot"], first, last)

    def log_alloc(self, slot, grant_cycle):
        self.owner_writes.setdefault(slot, []).append((grant_cycle + FLIGHT,
                                                       self.model.owner[slot]))

    def truncation_owner(self, event):
        """Truncation lookups leave in the order of their handshakes. An event
        of an older generation may meet an allocation of its slot, so it is
        checked against the owner at its lookup."""
        if not self.trunc_lookups:
            self.error(f"truncation event {event} without a handshake")
            return None
        cycle, taken = self.trunc_lookups.popleft()
        if (taken["slot"], taken["gen"]) != (event["slot"], event["gen"]):
            self.error(f"truncation event {event}, expected {taken}")
        return self.owner_at(event["slot"], cycle)

    def check_round_robin(self, port, valid):
        last = getattr(self, "last_hdr_port", PORTS - 1)
        for offset in range(1, PORTS + 1):
            candidate = (last + offset) % PORTS
            if (valid >> candidate) & 1:
                if candidate != port:
                    self.error(f"round robin picked ingress {port}, expected {candidate}")
                break
        self.last_hdr_port = port

    def apply(self, out, port=None):
        if out.dec is not None:
            self.expect_dec[port].append(out.dec)
        if out.send is not None:
            self.expect_send.append(out.send)
        for packet in out.ctrl:
            self.expect_ctrl.append(packet)
        if out.arm is not None:
            self.expect_arm.append(out.arm)
        if out.fault is not None:
            self.expect_fault.append(out.fault)
        if out.rsp is not None:
            self.expect_rsp.append(out.rsp)
        self.model_counts.update(out.counts)
        if out.alloc is not None:
            self.log_alloc(out.alloc, self.cycle)
        if out.detach is not None:
            slot = out.detach
            self.detach_snapshot[slot] = list(self.released_count)
            self.disarm_pending[slot] = self.model.ops[slot].gen

    def ctrl_room(self, sent):
        if self.drain == "none":
            return m.CTRL_QUEUE_DEPTH - sent
        return m.CTRL_QUEUE_DEPTH

    # ==========================================================================
    # Outputs against the model
    # ==========================================================================

    def compare(self, name, queue, got):
        if not queue:
            self.error(f"unexpected {name} {got}")
            return None
        want = queue.popleft()
        keys = [key for key in want if key != "port"]
        if any(want[key] != got[key] for key in keys):
            diff = {key: (got[key], want[key]) for key in keys if want[key] != got[key]}
            self.error(f"{name} mismatch (got, expected): {diff} in {got}")
        return want

    def check_outputs(self):
        dut = self.dut
        value = lambda signal: signal.value.to_unsigned()

        dec_valid = value(dut.o_dec_valid)
        for port in range(PORTS):
            if (dec_valid >> port) & 1:
                dec = f.unpack_element(f.DECISION, value(dut.o_dec), port)
                self.compare(f"decision on ingress {port}", self.expect_dec[port], dec)
                self.decisions.append((self.cycle, port, dec))
                if dec["action"] != m.DROP:
                    self.merged.add((dec["slot"], dec["gen"]))
                    self.released_count[port] += 1
                    self.schedule_delivery(port, dec)

        if int(dut.o_send_valid.value):
            send = f.SEND_REQ.unpack(value(dut.o_send))
            self.compare("send", self.expect_send, send)
            self.sends.append((self.cycle, send))
            policy = self.done_policy(send)
            if policy is not None:
                delay, fields = policy
                done = dict(kind=send["kind"], slot=send["slot"], gen=send["gen"],
                            group=send["group"], seq=send["seq"], sent=1, poisoned=0, flags=0)
                done.update(fields)
                self.done_due.append((self.cycle + delay, done))

        if int(dut.o_ctrl_valid.value):
            packet = f.CTRL_PKT.unpack(value(dut.o_ctrl))
            self.compare("control packet", self.expect_ctrl, packet)
            self.ctrl_log.append((self.cycle, packet))
            if self.ctrl_level >= m.CTRL_QUEUE_DEPTH:
                self.error("control packet sent to a full queue")
            self.ctrl_level += 1

        if int(dut.o_arm_valid.value):
            arm = f.TIMER_ARM.unpack(value(dut.o_arm))
            if arm["disarm"]:
                if self.disarm_pending.get(arm["slot"]) != arm["gen"]:
                    self.error(f"disarm of a slot not let go: {arm}")
                else:
                    del self.disarm_pending[arm["slot"]]
            else:
                self.compare("timer arm", self.expect_arm, arm)
                self.arm_log.append(arm)
                if arm["per_group"]:
                    self.group_armed[arm["group"]] = arm
                elif arm["kind"] == m.TIMER_RETENTION:
                    self.retention_armed[(arm["group"], arm["seq"])] = arm
                else:
                    self.deadline_armed[(arm["group"], arm["seq"])] = arm

        if int(dut.o_fault_valid.value):
            fault = f.FAULT.unpack(value(dut.o_fault))
            self.compare("fault", self.expect_fault, fault)
            self.faults.append(fault)

        if int(dut.o_cmd_rsp_valid.value):
            rsp = f.CMD_RSP.unpack(value(dut.o_cmd_rsp))
            self.compare("command response", self.expect_rsp, rsp)
            self.responses.append(rsp)

        counts = value(dut.o_count)
        if counts:
            for name, amount in f.PIPE_COUNT.unpack(counts).items():
                self.dut_counts[name] += amount

        if int(dut.o_free_valid.value):
            self.check_bank_free(f.SLOT_FREE.unpack(value(dut.o_free)))

        # Returns as the slot checker sees them, a cycle after the queue advances
        slot_check = dut.u_slot.u_slot_check
        if int(slot_check.return_valid_r.value):
            self.check_return(f.SLOT_FREE.unpack(value(slot_check.return_slot_r)))

    def check_bank_free(self, free):
        """The banks hear of a free as soon as its sends are done, ahead of the return."""
        slot = free["slot"]
        operation = self.model.ops.get(slot)
        if operation is None or not operation.detached:
            self.error(f"slot {slot} freed in the banks while its operation holds it")
            return
        if operation.sends:
            self.error(f"slot {slot} freed in the banks with {operation.sends} sends outstanding")
        if free["gen"] != (operation.gen + 1) % m.GEN_MODULO:
            self.error(f"slot {slot} freed in the banks with generation {free['gen']}")
        if slot in self.bank_freed:
            self.error(f"slot {slot} freed in the banks twice")
        self.bank_freed.add(slot)
        self.bank_frees.append((self.cycle, slot))

    def check_return(self, free):
        slot = free["slot"]
        operation = self.model.ops.get(slot)
        if operation is None or not operation.detached:
            self.error(f"slot {slot} returned while its operation holds it")
            return
        if operation.sends:
            self.error(f"slot {slot} returned with {operation.sends} sends outstanding")
        if free["gen"] != (operation.gen + 1) % m.GEN_MODULO:
            self.error(f"slot {slot} returned with generation {free['gen']}")
        if slot not in self.bank_freed:
            self.error(f"slot {slot} returned before the banks were told of its free")
        self.bank_freed.discard(slot)
        snapshot = self.detach_snapshot.pop(slot)
        for port in range(PORTS):
            if self.delivered_count[port] < snapshot[port]:
                self.error(f"slot {slot} returned before ingress {port} delivered")
        self.model.free_returned(slot)
        self.returns.append((self.cycle, slot))

    def schedule_delivery(self, port, dec):
        low, high = self.deliver_delay
        due = self.cycle + self.rng.randint(low, high)
        if self.delivery_due[port]:
            due = max(due, self.delivery_due[port][-1] + 1)
        self.delivery_due[port].append(due)
        key = (dec["slot"], dec["gen"])
        if key in self.trunc_next:
            del self.trunc_next[key]
            self.trunc_queue[port].append(dict(kind=m.SLOT_TRUNCATED, slot=dec["slot"],
                                               gen=dec["gen"]))

    def default_done(self, send):
        return self.rng.randint(2, 20), {}

    # ==========================================================================
    # Stimulus
    # ==========================================================================

    def create(self, gid, children, parent_port=63, up_rank=5, root=False, dtype=m.FP32,
               op=m.SUM, quota=0):
        self.cmd_queue.append(dict(kind=m.CREATE, group=gid, children=children,
                                   parent_port=parent_port, up_rank=up_rank, root=int(root),
                                   dtype=dtype, op=op, quota=quota))

    def destroy(self, gid):
        self.cmd_queue.append(dict(kind=m.DESTROY, group=gid))

    def query(self, gid):
        self.cmd_queue.append(dict(kind=m.QUERY, group=gid))

    def header(self, port, **fields):
        fields.setdefault("flags", 0)
        fields.setdefault("nack_reason", m.NACK_NONE)
        fields.setdefault("dtype", m.FP32)
        fields.setdefault("op", m.SUM)
        fields.setdefault("elem_count", 64)
        self.hdr_queue[port].append(fields)

    def contribute(self, gid, seq, rank, port=None, **fields):
        """A packet from a child, by default a contribution."""
        fields.setdefault("opcode", m.CONTRIBUTION)
        self.header(slice_of(rank) if port is None else port, down=0, group=gid,
                    seq=seq % 65536, rank=rank, **fields)

    def from_parent(self, gid, seq, opcode, parent_port=63, port=None, **fields):
        fields.setdefault("elem_count", 0 if opcode != m.RESULT else 64)
        self.header(slice_of(parent_port) if port is None else port, opcode=opcode, down=1,
                    group=gid, seq=seq % 65536, rank=fields.pop("rank", 9), **fields)

    def timer(self, kind, group=0, seq=0, slot=0, gen=0):
        self.timer_queue.append(dict(kind=kind, group=group, seq=seq, slot=slot, gen=gen))

    def expire_retention(self, gid, seq):
        arm = self.retention_armed.pop((gid, seq % 65536))
        self.timer(m.TIMER_RETENTION, gid, arm["seq"], arm["slot"], arm["gen"])

    def expire_deadline(self, gid, seq, kind=m.TIMER_RETRY):
        """A retry or abort deadline of the operation's last arm fires."""
        arm = self.deadline_armed[(gid, seq % 65536)]
        self.timer(kind, gid, arm["seq"], arm["slot"], arm["gen"])

    def set_retries(self, retries):
        """The RETRIES register, for operations opened from now on."""
        self.retries = retries
        self.model.retries = retries
        self.put("i_retries", retries)

    def expire_group(self, gid):
        arm = self.group_armed.pop(gid)
        self.timer(m.TIMER_GROUP, gid, arm["seq"])

    def poison(self, bank, slot, gen, delay=0):
        self.poison_due.append((self.cycle + delay, bank, dict(kind=m.SLOT_POISON, slot=slot,
                                                               gen=gen)))

    def slot_of(self, gid, seq):
        group = self.model.group(gid)
        entry = group.entries[seq % m.WINDOW]
        return entry.slot, self.model.ops[entry.slot].gen

    # ==========================================================================
    # Waiting and the end of a test
    # ==========================================================================

    def busy(self):
        returning = any(self.model.ops[slot].sends == 0 for slot in self.detach_snapshot)
        return any(self.hdr_queue) or any(self.trunc_queue) or self.trunc_lookups \
            or self.done_queue or self.model.checks \
            or self.timer_queue or self.cmd_queue or self.poison_due or self.done_due \
            or any(self.delivery_due) or self.ctrl_level and self.drain == "fast" \
            or returning

    async def settle(self, quiet=30, limit=20000):
        """Wait until every queue has drained and the pipeline is quiet."""
        calm = 0
        for _ in range(limit):
            await FallingEdge(self.dut.i_clk)
            calm = 0 if self.busy() else calm + 1
            if calm >= quiet:
                return
        raise AssertionError("testbench did not settle")

    async def until(self, predicate, limit=5000):
        for _ in range(limit):
            if predicate():
                return
            await FallingEdge(self.dut.i_clk)
        raise AssertionError("condition not reached")

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    def finish(self, minimum_decisions=1):
        self.dut._log.info(f"counters {dict(self.model_counts)}")
        self.dut._log.info(
            f"checked {len(self.decisions)} decisions, {len(self.sends)} sends, "
            f"{len(self.ctrl_log)} control packets, {len(self.faults)} faults, "
            f"{len(self.responses)} responses, {len(self.returns)} slot returns")
        problems = list(self.errors)
        if len(self.decisions) < minimum_decisions:
            problems.append(f"only {len(self.decisions)} decisions checked")
        for port in range(PORTS):
            if self.expect_dec[port]:
                problems.append(f"missing decisions on ingress {port}: "
                                f"{list(self.expect_dec[port])}")
        if self.model.checks:
            problems.append(f"group checks never granted: {list(self.model.checks)}")
        if self.trunc_lookups:
            problems.append(f"truncation events taken but never passed on: "
                            f"{[event for _, event in self.trunc_lookups]}")
        for name, queue in (("sends", self.expect_send), ("control packets", self.expect_ctrl),
                            ("timer arms", self.expect_arm), ("faults", self.expect_fault),
                            ("command responses", self.expect_rsp)):
            if queue:
                problems.append(f"missing {name}: {list(queue)}")
        names = set(self.model_counts) | set(self.dut_counts)
        for name in sorted(names):
            if self.model_counts[name] != self.dut_counts[name]:
                problems.append(f"counter {name}: {self.dut_counts[name]}, "
                                f"expected {self.model_counts[name]}")
        for slot, operation in self.model.ops.items():
            if operation.detached and operation.sends == 0 and self.drain == "fast":
                problems.append(f"slot {slot} let go but never returned")
        if self.disarm_pending:
            problems.append(f"slots never disarmed: {self.disarm_pending}")
        for problem in problems[:30]:
            self.dut._log.error(problem)
        assert not problems, f"{len(problems)} problems"
