"""Ring-buffer controller top level: reset, build words and the register port."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

WATCHDOG_NS = 100000

# Build words of the interface specification: ID, SIZE0, SIZE1
BUILD_WORDS = {
    "small": (0x56520001, 16 << 24 | 16 << 8 | 2, 4 << 24 | 4 << 16 | 8 << 8 | 4),
    "large": (0x56520101, 64 << 24 | 1024 << 8 | 8, 16 << 24 | 8 << 16 | 32 << 8 | 16),
}
HANDSHAKE_OUTPUTS = ("s_axis_volt_tready", "s_axis_trig_tready", "m_axis_dump_tvalid", "m_axi_awvalid",
                     "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready", "s_axil_awready",
                     "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid")
QUIET_OUTPUTS = ("m_axis_dump_tvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "irq")


def build_of(dut):
    # The build shows in the width of the delay table address
    return "large" if len(dut.regs_delay_addr) == 10 else "small"


async def start(dut):
    # The checkers arm at the first falling edge of rst_n and of the synchronized reset, so both are
    # raised first in case the random start left them low
    dut.rst_n.value = 1
    dut.u_rst_sync.sync_q.value = (1 << len(dut.u_rst_sync.sync_q)) - 1
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("s_axis_volt_tvalid", "s_axis_trig_tvalid", "m_axis_dump_tready", "m_axi_awready",
                 "m_axi_wready", "m_axi_bvalid", "m_axi_arready", "m_axi_rvalid"):
        getattr(dut, name).value = 0
    for name in ("s_axis_volt_tdata", "s_axis_volt_tuser", "s_axis_trig_tdata", "s_axis_trig_tlast",
                 "m_axi_bid", "m_axi_bresp", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast"):
        getattr(dut, name).value = 0
    axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
    await ClockCycles(dut.clk, 4)
    return axil


async def read(axil, address):
    response = await with_timeout(axil.read(address, 4), WATCHDOG_NS, "ns")
    return int.from_bytes(response.data, "little"), response.resp


async def write(axil, address, value):
    response = await with_timeout(axil.write(address, value.to_bytes(4, "little")), WATCHDOG_NS, "ns")
    return response.resp


@cocotb.test()
async def test_reset_release(dut):
    """Every ready and valid stays low in reset and at the first two edges after it, and a read then answers."""
    axil = await start(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for edge in range(2):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in HANDSHAKE_OUTPUTS:
            assert int(getattr(dut, name).value) == 0, f"{name} high at edge {edge + 1} after reset"
    value, resp = await read(axil, 0x000)
    assert resp == AxiResp.OKAY and value == BUILD_WORDS[build_of(dut)][0], f"ID 0x{value:08x} {resp}"


@cocotb.test()
async def test_build_words_and_map(dut):
    """ID and SIZE words of the build, reset status, an unmapped address and a read-only write."""
    axil = await start(dut)
    dut.rst_n.value = 1
    build = build_of(dut)
    for address, expected in zip((0x000, 0x004, 0x008), BUILD_WORDS[build]):
        value, resp = await read(axil, address)
        assert resp == AxiResp.OKAY and value == expected, f"0x{address:03x}: 0x{value:08x}, 0x{expected:08x}"
    value, resp = await read(axil, 0x014)
    assert resp == AxiResp.OKAY and value == 0x3, f"STATUS 0x{value:x} after reset"
    for address in (0x00C, 0x058, 0x144, 0xFFC):
        value, resp = await read(axil, address)
        assert resp == AxiResp.SLVERR and value == 0, f"unmapped 0x{address:03x}: 0x{value:x} {resp}"
        assert await write(axil, address, 0xFFFFFFFF) == AxiResp.SLVERR
    assert await write(axil, 0x000, 0) == AxiResp.SLVERR
    assert await write(axil, 0x03C, 0x1234) == AxiResp.OKAY
    value, resp = await read(axil, 0x03C)
    assert resp == AxiResp.OKAY and value == 0x1234, f"PRE read back 0x{value:x}"


@cocotb.test()
async def test_enable_with_no_traffic(dut):
    """Enabling and disabling with nothing coming in leaves the block quiet and drained again."""
    axil = await start(dut)
    dut.rst_n.value = 1
    assert await write(axil, 0x018, 0x77) == AxiResp.OKAY
    assert await write(axil, 0x010, 1) == AxiResp.OKAY
    value, _ = await read(axil, 0x014)
    assert value & 0x0B == 0x09, f"STATUS 0x{value:x} while enabled and idle"
    assert await write(axil, 0x018, 0x78) == AxiResp.SLVERR
    assert await write(axil, 0x010, 0) == AxiResp.OKAY
    for _ in range(100):
        await RisingEdge(dut.clk)
        for name in QUIET_OUTPUTS:
            assert int(getattr(dut, name).value) == 0, f"{name} active with no traffic"
    value, _ = await read(axil, 0x014)
    assert value & 0x0F == 0x03, f"STATUS 0x{value:x} after disable"
    for address in range(0x100, 0x144, 4):
        value, resp = await read(axil, address)
        assert resp == AxiResp.OKAY and value == 0, f"counter 0x{address:03x} = {value} with no traffic"
