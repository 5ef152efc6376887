# ==============================================================================
# test_reset.py : reset in mid-traffic and the first cycle after reset
# ==============================================================================

import cocotb
import numpy as np
from cocotb.triggers import Timer

from env import SLICES, SWEEP_CYCLES, GroupTraffic, Inr, mask_of, run_groups
from model import (REG_RESET, CommandStatus, DType, FaultKind, GroupConfig,
                   GroupState, Operator, Reg)

OKAY   = 0
SLVERR = 2


# ------------------------------------------------------------------------------
# Port watch and traffic
# ------------------------------------------------------------------------------


class PortWatch:
    """Checks the ports against the reset table of the specification each cycle."""

    def __init__(self, inr):
        self.inr = inr
        self.dut = inr.dut
        self.phase = "run"
        self.problems = []
        self.release = None
        self.rx_ready = [getattr(self.dut, f"o_rx{index}_tready") for index in range(SLICES)]
        self.tx_valid = [getattr(self.dut, f"o_tx{index}_tvalid") for index in range(SLICES)]
        self.axil_ready = {name: getattr(self.dut, f"o_axil_{name}") for name in ("awready", "wready", "arready")}
        self.axil_valid = {name: getattr(self.dut, f"o_axil_{name}") for name in ("bvalid", "rvalid")}
        self.offers = [getattr(self.dut, f"i_rx{index}_tvalid") for index in range(SLICES)] \
            + [getattr(self.dut, f"i_axil_{name}valid") for name in ("aw", "w", "ar")]
        self.reset_cycles = 0
        self.offered = 0
        inr.cycle_hooks.append(self)

    def sweep(self, release: int):
        """Watch the sweep after a reset that ended at the edge of cycle release."""
        self.phase = "sweep"
        self.release = release

    def __call__(self, cycle: int):
        if not int(self.dut.i_rst_n.value):
            self.reset_cycles += 1
            self.offered += all(int(port.value) for port in self.offers)
        if self.phase == "run":
            return
        if self.phase == "sweep" and cycle - self.release >= SWEEP_CYCLES:
            self.phase = "run"
            return
        for index in range(SLICES):
            if int(self.rx_ready[index].value):
                self.problems.append(f"cycle {cycle} ({self.phase}): TREADY of ingress {index} high")
            if int(self.tx_valid[index].value):
                self.problems.append(f"cycle {cycle} ({self.phase}): TVALID of egress {index} high")
        if int(self.dut.o_irq.value):
            self.problems.append(f"cycle {cycle} ({self.phase}): o_irq high")
        if self.phase == "reset":
            for name, port in {**self.axil_ready, **self.axil_valid}.items():
                if int(port.value):
                    self.problems.append(f"cycle {cycle}: {name.upper()} high during reset")
        del self.problems[20:]


def offer(dut, valid: int):
    """A beat on every ingress and an AXI4-Lite write and read, driven past the
    bus models, which lower their valids when reset starts."""
    for index in range(SLICES):
        getattr(dut, f"i_rx{index}_tvalid").value = valid
    dut.i_axil_awaddr.value = Reg.IRQ_ENABLE
    dut.i_axil_wdata.value = 1
    dut.i_axil_wstrb.value = 0xF
    dut.i_axil_araddr.value = Reg.TIMEOUT
    for name in ("awvalid", "wvalid", "arvalid"):
        getattr(dut, f"i_axil_{name}").value = valid


def start_traffic(inr, gids):
    traffics = [GroupTraffic(inr, gid, range(1000), [1024, 333, 57], spread=20, parent_delay=10)
                for gid in gids]
    task = cocotb.start_soon(run_groups(traffics))
    return task, traffics


async def create_groups(inr):
    gids = []
    for index in range(6):
        ports = [index, 16 + index * 2, 32 + index * 3, 48 + index]
        await inr.group_create(gid=400 + index, children=mask_of(ports), parent_port=63, root=index % 2 == 0,
                               dtype=("fp32", "int32")[index % 2], op="sum", quota=8, rank=index)
        gids.append(400 + index)
    return gids


# ------------------------------------------------------------------------------
# Reset in mid-traffic
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Reset while all ingresses and egresses are busy, then full operation again."""
    inr = Inr(dut)
    await inr.start()
    inr.set_gaps(0.9)
    inr.set_backpressure(0.8)
    watch = PortWatch(inr)
    task, traffics = start_traffic(inr, await create_groups(inr))
    await inr.cycles(3000 + inr.rng.randrange(500))
    assert any(source.busy for source in inr.sources), "no traffic in flight at the reset"

    # Reset with transfers offered in every cycle of it. The offer starts just
    # after the edge at which reset is asserted, once the reset has flushed the
    # ingress models, and ends with the reset.
    task.cancel()
    for traffic in traffics:
        traffic.stop()
    watch.phase = "reset"
    reset = cocotb.start_soon(inr.reset(length=8))
    await Timer(1, "ps")
    offer(dut, 1)
    await reset
    offer(dut, 0)
    watch.sweep(inr.cycle)
    while not await inr.read(Reg.STATUS) & 1:
        await inr.cycles(8)
    watch.phase = "run"

    # Nothing survives the reset
    for address in (Reg.TIMEOUT, Reg.RETENTION, Reg.IRQ_ENABLE, Reg.FAULT_LEVEL):
        assert await inr.read(address) == REG_RESET[address], f"{Reg(address).name} not at its reset value"
    assert await inr.group_query(400) == GroupState.FREE
    assert all(value == 0 for value in await inr.read_counters()), "a counter survived the reset"

    await inr.configure()
    gids = await create_groups(inr)
    traffics = [GroupTraffic(inr, gid, range(12), [1024, 333, 57], spread=20, parent_delay=10) for gid in gids]
    await run_groups(traffics)
    await inr.finish()
    assert not watch.problems, "; ".join(watch.problems)
    assert watch.reset_cycles and watch.offered == watch.reset_cycles, \
        f"transfers offered in {watch.offered} of {watch.reset_cycles} reset cycles"


# ------------------------------------------------------------------------------
# First cycle after reset
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_access_after_reset(dut):
    """An access on every port in the first cycle after reset ends."""
    inr = Inr(dut)
    await inr.start(retention=5000, timeout=1250, irq=False)
    await inr.group_create(gid=77, children=mask_of([1, 17, 33, 49]), root=True, quota=4)
    watch = PortWatch(inr)

    # One packet per ingress
    transfers = [inr.queue(index, inr.contribution_frame(16 * index + 1, 77, 0, np.ones(8, np.float32)),
                           hold=True) for index in range(SLICES)]
    seen = {"write": None, "read": None, "bresp": None, "rdata": None, "rresp": None}
    timeline = {}
    dut_ports = dut

    def at_reset_end(cycle):
        if timeline.get("release") == cycle:
            dut_ports.i_rst_n.value = 1
            dut_ports.i_axil_awaddr.value = Reg.IRQ_ENABLE
            dut_ports.i_axil_wdata.value = 1
            dut_ports.i_axil_wstrb.value = 0xF
            dut_ports.i_axil_awvalid.value = 1
            dut_ports.i_axil_wvalid.value = 1
            dut_ports.i_axil_araddr.value = Reg.RETENTION
            dut_ports.i_axil_arvalid.value = 1
            for transfer in transfers:
                transfer.hold_first = False
            watch.sweep(cycle)
        elif timeline.get("release") == cycle - 1:
            seen["write"] = int(dut_ports.o_axil_awready.value) and int(dut_ports.o_axil_wready.value)
            seen["read"] = int(dut_ports.o_axil_arready.value)
            dut_ports.i_axil_awvalid.value = 0
            dut_ports.i_axil_wvalid.value = 0
            dut_ports.i_axil_arvalid.value = 0
        if int(dut_ports.o_axil_bvalid.value) and int(dut_ports.i_axil_bready.value) and seen["bresp"] is None:
            seen["bresp"] = int(dut_ports.o_axil_bresp.value)
        if int(dut_ports.o_axil_rvalid.value) and int(dut_ports.i_axil_rready.value) and seen["rdata"] is None:
            seen["rdata"] = int(dut_ports.o_axil_rdata.value)
            seen["rresp"] = int(dut_ports.o_axil_rresp.value)

    # Reset, then first-cycle accesses
    dut.i_rst_n.value = 0
    for source in inr.sources:
        source.idle()

    # The mid-traffic test watches the first edge in reset
    await inr.edge
    watch.phase = "reset"
    inr.model.reset()
    inr.scoreboard.clear()
    timeline["release"] = inr.cycle + 3
    inr.cycle_hooks.append(at_reset_end)
    while seen["rdata"] is None or seen["bresp"] is None:
        assert inr.cycle < timeline["release"] + 200, "no AXI4-Lite response after reset"
        await inr.edge

    # The responses also reached the bus model's own queues, which are emptied
    # once it has surely seen them, or every later access would be one behind
    await inr.cycles(8)
    inr.axil.write_if.b_channel.clear()
    inr.axil.read_if.r_channel.clear()
    release = timeline["release"]
    problems = []
    if not seen["write"]:
        problems.append("write in the first cycle after reset not accepted in that cycle")
    if not seen["read"]:
        problems.append("read in the first cycle after reset not accepted in that cycle")
    if seen["bresp"] != OKAY or seen["rresp"] != OKAY:
        problems.append(f"responses {seen['bresp']} and {seen['rresp']} to the first accesses")
    if seen["rdata"] != REG_RESET[Reg.RETENTION]:
        problems.append(f"RETENTION read {seen['rdata']} after reset")

    # Command during the sweep
    if await inr.read(Reg.STATUS) & 1:
        problems.append("STATUS shows the sweep done too early")
    await inr.write(Reg.GRP_CHILDREN_LO, 0b110)
    await inr.write(Reg.GRP_CHILDREN_HI, 0)
    await inr.write(Reg.GRP_CONFIG, 1 << 16)
    await inr.write(Reg.GRP_QUOTA, 2)
    await inr.write(Reg.GRP_ID, 78)
    await inr.write(Reg.GRP_CMD, 1)
    word = await inr.read(Reg.GRP_STATUS)
    if not word & 1:
        problems.append(f"group command not busy during the sweep (GRP_STATUS {word:#x})")
    elif await inr.write_raw(Reg.GRP_CMD, 2) != SLVERR:
        problems.append("second command while busy not refused")

    # Ingress held for the sweep
    for transfer in transfers:
        await inr.wait_transfer(transfer, timeout=4 * SWEEP_CYCLES)
        if transfer.start_cycle - release < SWEEP_CYCLES:
            problems.append(f"ingress accepted a beat {transfer.start_cycle - release} cycles after reset")
        assert transfer.outcome.fault == FaultKind.HDR_MEMBERSHIP
    problems += watch.problems
    for _ in range(100):
        word = await inr.read(Reg.GRP_STATUS)
        if not word & 1:
            break
    assert word & 1 == 0 and word >> 4 & 0xF == CommandStatus.OK, f"GRP_STATUS {word:#x} after the sweep"
    inr.model.create(78, GroupConfig(children=0b110, root=True, dtype=DType.FP32, operator=Operator.SUM,
                                     quota=2))
    assert await inr.group_query(78) == GroupState.ACTIVE

    # Interrupt from the first write
    records = await inr.faults()
    if len(records) != SLICES:
        enable = await inr.read(Reg.IRQ_ENABLE)
        level = await inr.read(Reg.FAULT_LEVEL)
        problems.append(f"{len(records)} fault records after the interrupt, IRQ_ENABLE {enable}, "
                        f"FAULT_LEVEL {level}")
        await inr.write(Reg.IRQ_ENABLE, 1)
        await inr.faults()
    if int(dut.o_irq.value):
        problems.append("o_irq high with the fault queue drained")
    await inr.contribute(port=1, gid=78, seq=0, data=np.ones(4, np.float32))
    await inr.contribute(port=2, gid=78, seq=0, data=np.ones(4, np.float32))
    await inr.wait_multicast(78, 0)
    for problem in problems:
        inr.log.error(problem)
    await inr.finish()
    assert not problems, "; ".join(problems)


# ------------------------------------------------------------------------------
# Responses held across reset
# ------------------------------------------------------------------------------


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_with_responses_held(dut):
    """Reset with both AXI4-Lite responses, an egress packet and the interrupt pending."""
    inr = Inr(dut)
    await inr.start()
    watch = PortWatch(inr)
    tx_valid = watch.tx_valid

    # Interrupt from a contribution to a group that does not exist
    await inr.contribute(port=5, gid=90, seq=0, data=np.ones(4, np.float32))
    start = inr.cycle
    while not int(dut.o_irq.value):
        assert inr.cycle - start < 2000, "no interrupt for the membership fault"
        await inr.edge

    # Multicast stalled on the egress
    await inr.group_create(gid=91, children=mask_of([2, 18]), root=True, quota=2)
    inr.hold_egress()
    await inr.contribute(port=2, gid=91, seq=0, data=np.ones(4, np.float32))
    await inr.contribute(port=18, gid=91, seq=0, data=np.ones(4, np.float32))
    start = inr.cycle
    while not any(int(valid.value) for valid in tx_valid):
        assert inr.cycle - start < 2000, "no egress packet held by backpressure"
        await inr.edge

    # Write and read answered but held, BREADY and RREADY low
    b_channel = inr.axil.write_if.b_channel
    r_channel = inr.axil.read_if.r_channel
    b_channel.pause = True
    r_channel.pause = True
    await inr.cycles(2)
    dut.i_axil_awaddr.value = Reg.IRQ_ENABLE
    dut.i_axil_wdata.value = 1
    dut.i_axil_wstrb.value = 0xF
    dut.i_axil_araddr.value = Reg.TIMEOUT
    dut.i_axil_awvalid.value = 1
    dut.i_axil_wvalid.value = 1
    dut.i_axil_arvalid.value = 1
    pending = {"aw": True, "w": True, "ar": True}
    start = inr.cycle
    while any(pending.values()) or not (int(dut.o_axil_bvalid.value) and int(dut.o_axil_rvalid.value)):
        assert inr.cycle - start < 50, "write and read not answered"
        await inr.edge
        assert not int(dut.i_axil_bready.value) and not int(dut.i_axil_rready.value)
        for name in pending:
            if pending[name] and int(getattr(dut, f"o_axil_{name}ready").value):
                pending[name] = False
                getattr(dut, f"i_axil_{name}valid").value = 0
    held_data = int(dut.o_axil_rdata.value)
    await inr.cycles(3)
    held = {
        "BVALID": int(dut.o_axil_bvalid.value),
        "RVALID": int(dut.o_axil_rvalid.value),
        "o_irq": int(dut.o_irq.value),
        "TVALID": int(any(int(valid.value) for valid in tx_valid)),
    }
    assert all(held.values()), f"not every valid output high before the reset: {held}"
    assert held_data == inr.model.timeout, f"TIMEOUT read {held_data}, expected {inr.model.timeout}"

    # Reset, then a write and a read in the first cycle after it
    watch.phase = "reset"
    await inr.reset(length=4)
    watch.sweep(inr.cycle)
    inr.hold_egress(False)
    b_channel.pause = False
    r_channel.pause = False
    dut.i_axil_awaddr.value = Reg.IRQ_ENABLE
    dut.i_axil_wdata.value = 1
    dut.i_axil_araddr.value = Reg.RETENTION
    dut.i_axil_awvalid.value = 1
    dut.i_axil_wvalid.value = 1
    dut.i_axil_arvalid.value = 1
    await inr.edge
    taken = {name: int(getattr(dut, f"o_axil_{name}ready").value) for name in ("aw", "w", "ar")}
    dut.i_axil_awvalid.value = 0
    dut.i_axil_wvalid.value = 0
    dut.i_axil_arvalid.value = 0
    problems = [f"{name.upper()}READY low in the first cycle after reset"
                for name, ready in taken.items() if not ready]

    # Responses to the first accesses
    bresp = rresp = rdata = None
    for _ in range(50):
        await inr.edge
        if bresp is None and int(dut.o_axil_bvalid.value) and int(dut.i_axil_bready.value):
            bresp = int(dut.o_axil_bresp.value)
        if rresp is None and int(dut.o_axil_rvalid.value) and int(dut.i_axil_rready.value):
            rresp = int(dut.o_axil_rresp.value)
            rdata = int(dut.o_axil_rdata.value)
        if bresp is not None and rresp is not None:
            break
    await inr.cycles(8)
    b_channel.clear()
    r_channel.clear()
    if (bresp, rresp) != (OKAY, OKAY):
        problems.append(f"responses {bresp} and {rresp} to the first accesses")
    if rdata != REG_RESET[Reg.RETENTION]:
        problems.append(f"RETENTION read {rdata} after reset, expected {REG_RESET[Reg.RETENTION]}")
    if await inr.read(Reg.IRQ_ENABLE) != 1:
        problems.append("write to IRQ_ENABLE in the first cycle after reset lost")

    # One operation after the sweep
    await inr.wait_initialized()
    await inr.configure()
    await inr.group_create(gid=92, children=mask_of([2, 18]), root=True, quota=2)
    await inr.contribute(port=2, gid=92, seq=0, data=np.ones(4, np.float32))
    await inr.contribute(port=18, gid=92, seq=0, data=np.ones(4, np.float32))
    await inr.wait_multicast(92, 0)
    problems += watch.problems
    for problem in problems:
        inr.log.error(problem)
    await inr.finish()
    assert not problems, "; ".join(problems)
