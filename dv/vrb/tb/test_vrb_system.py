"""The small matched-filter bank's trigger stream drives the small controller."""

import cocotb

# vrb_bench puts the bank's testbench on the path
from vrb_bench import VrbBench, dispersed_delays

from mfb_bench import Bench
from mfb_stimulus import Traffic, directed_pulses

# Inputs of the controller in the wrapper, held at zero until its bench takes them over
CONTROLLER_INPUTS = [
    "s_axis_volt_tdata", "s_axis_volt_tuser", "s_axis_volt_tvalid", "m_axis_dump_tready",
    "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_arready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
    "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid", "s_axil_bready",
    "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready",
]


@cocotb.test()
async def test_bank_triggers_give_dumps(dut):
    """Pulses over every series of the bank for three periods. Every trigger that the bank sends is one dump,
    with the windows that the controller's model computes from it. No voltages are streamed, so every packet waits
    out the wait limit and reads not written."""
    for name in CONTROLLER_INPUTS:
        getattr(dut, "vrb_" + name).value = 0

    # The random start can leave the bank's reset synchronizer low, and then its reset never falls
    # in simulation, so the bank's flops would keep their random values up to the first clock edge
    # while a real flop is held clear. We set the synchronizer high before the bench's falling reset,
    # so that the reset reaches every flop of the bank before any edge.
    dut.u_bank.u_rst_sync.sync_q.value = 0b11
    bank = Bench(dut, seed=91, trigger_ready=1.0)
    bank.trigger_drops_allowed = True
    await bank.start()
    controller = VrbBench(dut, seed=92, prefix="vrb_", trigger_source=False, max_cycles=2_000_000,
                          quiet_cycles=100_000)
    build = await controller.start(ticker=bank.env.ticker)
    await controller.configure(f=4, ratio=0x100, pre=4, post=4, wait_limit=200, delays=dispersed_delays(build))

    traffic = Traffic(bank.build, 91)
    await bank.enable()
    await bank.run(traffic.periods(3, lambda period, beam: directed_pulses(traffic, period, beam)))
    await bank.finish()
    bank_triggers = bank.env.trig_sink.triggers[bank.trigger_start:]
    assert bank_triggers, "the bank sent no trigger"

    controller.triggers_sent = len(bank_triggers)
    await controller.finish()
    controller.assert_clean()
    dumps = controller.dumps_seen()
    assert len(dumps) == len(bank_triggers), f"{len(dumps)} dumps for {len(bank_triggers)} triggers"
    for dump, (word0, word1, cycle) in zip(dumps, bank_triggers):
        assert dump["header"][0] == word0 | word1 << 64, "a dump header does not carry its trigger"
