"""Reset of the synthesized netlist from unknown register contents."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

# Control outputs (valid, ready and irq of each port) and every input but clk and rst_n, by top
CONTROL_OUTPUTS = {
    "mfb_top": [
        "s_axis_tready",
        "m_axi_ctx_arvalid",
        "m_axi_ctx_rready",
        "m_axi_ctx_awvalid",
        "m_axi_ctx_wvalid",
        "m_axi_ctx_bready",
        "m_axi_ring_awvalid",
        "m_axi_ring_wvalid",
        "m_axi_ring_bready",
        "m_axis_trig_tvalid",
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_bvalid",
        "s_axil_arready",
        "s_axil_rvalid",
        "irq",
    ],
    "mfb_vrb": [
        "s_axis_volt_tready",
        "s_axis_trig_tready",
        "m_axis_dump_tvalid",
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_bready",
        "m_axi_arvalid",
        "m_axi_rready",
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_bvalid",
        "s_axil_arready",
        "s_axil_rvalid",
        "irq",
    ],
    "mfb_fdmt": [
        "s_axis_spec_tready",
        "m_axis_tvalid",
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_bready",
        "m_axi_arvalid",
        "m_axi_rready",
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_bvalid",
        "s_axil_arready",
        "s_axil_rvalid",
        "irq",
    ],
}

INPUTS = {
    "mfb_top": [
        "s_axis_tdata",
        "s_axis_tuser",
        "s_axis_tvalid",
        "s_axis_tlast",
        "m_axi_ctx_arready",
        "m_axi_ctx_rid",
        "m_axi_ctx_rdata",
        "m_axi_ctx_rresp",
        "m_axi_ctx_rlast",
        "m_axi_ctx_rvalid",
        "m_axi_ctx_awready",
        "m_axi_ctx_wready",
        "m_axi_ctx_bid",
        "m_axi_ctx_bresp",
        "m_axi_ctx_bvalid",
        "m_axi_ring_awready",
        "m_axi_ring_wready",
        "m_axi_ring_bid",
        "m_axi_ring_bresp",
        "m_axi_ring_bvalid",
        "m_axis_trig_tready",
        "s_axil_awaddr",
        "s_axil_awprot",
        "s_axil_awvalid",
        "s_axil_wdata",
        "s_axil_wstrb",
        "s_axil_wvalid",
        "s_axil_bready",
        "s_axil_araddr",
        "s_axil_arprot",
        "s_axil_arvalid",
        "s_axil_rready",
    ],
    "mfb_vrb": [
        "s_axis_volt_tdata",
        "s_axis_volt_tuser",
        "s_axis_volt_tvalid",
        "s_axis_trig_tdata",
        "s_axis_trig_tlast",
        "s_axis_trig_tvalid",
        "m_axis_dump_tready",
        "m_axi_awready",
        "m_axi_wready",
        "m_axi_bid",
        "m_axi_bresp",
        "m_axi_bvalid",
        "m_axi_arready",
        "m_axi_rid",
        "m_axi_rdata",
        "m_axi_rresp",
        "m_axi_rlast",
        "m_axi_rvalid",
        "s_axil_awaddr",
        "s_axil_awprot",
        "s_axil_awvalid",
        "s_axil_wdata",
        "s_axil_wstrb",
        "s_axil_wvalid",
        "s_axil_bready",
        "s_axil_araddr",
        "s_axil_arprot",
        "s_axil_arvalid",
        "s_axil_rready",
    ],
    "mfb_fdmt": [
        "s_axis_spec_tdata",
        "s_axis_spec_tuser",
        "s_axis_spec_tvalid",
        "s_axis_spec_tlast",
        "m_axis_tready",
        "m_axi_awready",
        "m_axi_wready",
        "m_axi_bid",
        "m_axi_bresp",
        "m_axi_bvalid",
        "m_axi_arready",
        "m_axi_rid",
        "m_axi_rdata",
        "m_axi_rresp",
        "m_axi_rlast",
        "m_axi_rvalid",
        "s_axil_awaddr",
        "s_axil_awprot",
        "s_axil_awvalid",
        "s_axil_wdata",
        "s_axil_wstrb",
        "s_axil_wvalid",
        "s_axil_bready",
        "s_axil_araddr",
        "s_axil_arprot",
        "s_axil_arvalid",
        "s_axil_rready",
    ],
}

RESET_CYCLES = 8
WATCH_CYCLES = 200


def idle_inputs(dut):
    for name in INPUTS[dut._name]:
        getattr(dut, name).value = 0


@cocotb.test()
async def test_reset_from_unknown(dut):
    """Every register starts unknown. Reset must leave every control output known, and keep it so."""
    controls = CONTROL_OUTPUTS[dut._name]
    idle_inputs(dut)
    dut.rst_n.value = 1
    cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())

    # Before the first reset the netlist must show unknowns, or this run proves nothing
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    unknown_before = [name for name in controls if not getattr(dut, name).value.is_resolvable]
    dut._log.info("%d control outputs unknown before reset", len(unknown_before))
    assert unknown_before, "every control output was known before any reset, so the run did not start from unknowns"

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    unknown = {}
    for cycle in range(WATCH_CYCLES):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        for name in controls:
            if not getattr(dut, name).value.is_resolvable and name not in unknown:
                unknown[name] = cycle
    dut._log.info("%d control outputs watched for %d clocks after reset", len(controls), WATCH_CYCLES)
    assert not unknown, f"control outputs unknown after reset (first clock seen): {unknown}"
