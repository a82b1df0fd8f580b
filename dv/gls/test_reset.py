import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from env import CLOCK_PERIOD_PS

INPUTS = ("s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
          "s_axil_bready", "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready",
          "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid", "m_axi_arready",
          "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid")
CONTROL_OUTPUTS = ("irq", "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp", "s_axil_arready",
                   "s_axil_rvalid", "s_axil_rresp", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready",
                   "m_axi_arvalid", "m_axi_rready")
RESET_CYCLES = 16
CHECK_CYCLES = 256


def unknown(dut, names):
    return [name for name in names if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def test_reset_outputs(dut):
    # every flop of the netlist starts at x, the inputs are idle and known
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()

    known_in_reset = None
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        if known_in_reset is None and not unknown(dut, CONTROL_OUTPUTS):
            known_in_reset = cycle
    dut._log.info("control outputs known from reset cycle %s", known_in_reset)

    dut.rst_n.value = 1
    failures = []
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        names = unknown(dut, CONTROL_OUTPUTS)
        if names:
            failures.append(f"cycle {cycle}: {' '.join(names)}")
    assert not failures, "control outputs unknown after reset release, " + "; ".join(failures[:8])
