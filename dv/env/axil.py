# ==============================================================================
# axil.py : AXI4-Lite bus of inr_top for cocotbext-axi
# ==============================================================================

from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.axil_channels import (AxiLiteARBus, AxiLiteAWBus,
                                         AxiLiteBBus, AxiLiteReadBus,
                                         AxiLiteRBus, AxiLiteWBus,
                                         AxiLiteWriteBus)

CHANNELS = {
    AxiLiteAWBus: {"awaddr": "i_axil_awaddr", "awvalid": "i_axil_awvalid", "awready": "o_axil_awready"},
    AxiLiteWBus:  {"wdata": "i_axil_wdata", "wstrb": "i_axil_wstrb", "wvalid": "i_axil_wvalid",
                   "wready": "o_axil_wready"},
    AxiLiteBBus:  {"bresp": "o_axil_bresp", "bvalid": "o_axil_bvalid", "bready": "i_axil_bready"},
    AxiLiteARBus: {"araddr": "i_axil_araddr", "arvalid": "i_axil_arvalid", "arready": "o_axil_arready"},
    AxiLiteRBus:  {"rdata": "o_axil_rdata", "rresp": "o_axil_rresp", "rvalid": "o_axil_rvalid",
                   "rready": "i_axil_rready"},
}


def _channel(dut, base):
    # The ports carry i_/o_ prefixes, so every signal is named in full
    named = type(f"{base.__name__}Named", (base,), {"_signals": CHANNELS[base], "_optional_signals": {}})
    return named(dut, None)


def axil_bus(dut) -> AxiLiteBus:
    write = AxiLiteWriteBus(_channel(dut, AxiLiteAWBus), _channel(dut, AxiLiteWBus),
                            _channel(dut, AxiLiteBBus))
    read = AxiLiteReadBus(_channel(dut, AxiLiteARBus), _channel(dut, AxiLiteRBus))
    return AxiLiteBus(write, read)


def axil_master(dut) -> AxiLiteMaster:
    return AxiLiteMaster(axil_bus(dut), dut.i_clk, dut.i_rst_n, reset_active_level=False)
