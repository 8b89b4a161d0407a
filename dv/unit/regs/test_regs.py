"""Register file of mfb_regs against the reference model's register rules."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from mfb_model import ADDRESS, COUNTERS, Build, MfbModel
from mfb_model.registers import coef_address, gd_address

BUILD = Build.small()
RESPONSE = {AxiResp.OKAY: "OKAY", AxiResp.SLVERR: "SLVERR"}
IDLE_INPUTS = ("ingest_idle", "ctx_idle", "dec_idle", "norm_idle", "clus_idle", "topk_idle", "coin_idle",
               "out_idle")
PULSE_INPUTS = {
    "CNT_BLOCK": "time_cnt_block", "CNT_GAP": "time_cnt_gap", "CNT_SHORT": "ingest_cnt_short",
    "CNT_LONG": "ingest_cnt_long", "CNT_RANGE": "ingest_cnt_range", "CNT_ORDER": "ingest_cnt_order",
    "CNT_CTX_ERR": "ctx_cnt_axi_err", "CNT_CTX_ABSENT": "ctx_cnt_absent", "CNT_CAND": "peak_cnt_cand",
    "CNT_EARLY": "clus_cnt_early", "CNT_CARRY_FULL": "clus_cnt_carry_full",
    "CNT_FORCED": "clus_cnt_forced", "CNT_LIST": "out_cnt_list", "CNT_LIST_DROP": "out_cnt_list_drop",
    "CNT_TRIG": "out_cnt_trig", "CNT_TRIG_DROP": "out_cnt_trig_drop", "CNT_RING_ERR": "out_cnt_axi_err",
    "CNT_COIN_VETO": "out_cnt_trig_veto", "CNT_COIN_PARTIAL": "coin_cnt_partial",
}
AMOUNT_INPUTS = {
    "CNT_MISSING": ("ingest_cnt_missing", 2047),
    "CNT_DISCARD": ("topk_cnt_discard", 63),
    "CNT_CAND_DROP": ("out_cnt_cand_drop", 255),
    "CNT_COIN_FLAG": ("coin_cnt_flag", 255),
    "CNT_COIN_DROP": ("coin_cnt_drop", 255),
}
WATCHDOG_NS = 200000


class FilterWindow:
    """The filter bank's side of the coefficient window, with its registered read."""

    def __init__(self, dut):
        self.dut = dut
        self.words = {}

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.regs_coef_wr_valid.value:
                key = (int(dut.regs_coef_wr_bank.value), int(dut.regs_coef_wr_addr.value))
                data = int(dut.regs_coef_wr_data.value)
                self.words[key] = data & 0x1FF if key[1] & 0x100 else data
            if dut.regs_coef_rd_valid.value:
                key = (int(dut.regs_coef_rd_bank.value), int(dut.regs_coef_rd_addr.value))
                dut.fir_coef_rd_data.value = self.words.get(key, 0)


class IngestSide:
    """The ingest's side of the bank handshake: it takes up the register's bank a clock later, unless held."""

    def __init__(self, dut):
        self.dut = dut
        self.hold = False

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.hold:
                dut.ingest_bank_next.value = int(dut.regs_bank_next.value)


class RegsBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = MfbModel(BUILD)
        self.window = FilterWindow(dut)
        self.ingest = IngestSide(dut)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.ring_resets = 0
        self.flush_rises = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.fir_coef_rd_data.value = 0
        dut.out_ring_head.value = 0
        for name in ("ingest_bset_start", "ingest_bset_bank", "ingest_bank_next", "out_set_done", "out_set_bank", "out_irq_list",
                     "clus_flush_done") + tuple(PULSE_INPUTS.values()):
            getattr(dut, name).value = 0
        for name, _ in AMOUNT_INPUTS.values():
            getattr(dut, name).value = 0
        for name in IDLE_INPUTS:
            getattr(dut, name).value = 1
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        cocotb.start_soon(self.window.run())
        cocotb.start_soon(self.ingest.run())
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.ring_resets += int(dut.regs_ring_reset.value)
            self.flush_rises += int(dut.regs_flush.value)

    async def read(self, address):
        response = await with_timeout(self.axil.read(address, 4), WATCHDOG_NS, "ns")
        return int.from_bytes(response.data, "little"), RESPONSE[response.resp]

    async def write(self, address, data, strb=0xF):
        lanes = [lane for lane in range(4) if strb >> lane & 1]
        first, last = lanes[0], lanes[-1]
        assert lanes == list(range(first, last + 1)), "the bus master writes contiguous lanes only"
        payload = (data & 0xFFFFFFFF).to_bytes(4, "little")[first:last + 1]
        response = await with_timeout(self.axil.write(address + first, payload), WATCHDOG_NS, "ns")
        return RESPONSE[response.resp]

    async def both_write(self, address, data, strb=0xF):
        """Write to the design and the model, and require the same response."""
        expected = self.model.write_reg(address, data, strb)
        got = await self.write(address, data, strb)
        assert got == expected, f"write 0x{address:03x} = 0x{data:x} (strobes {strb:04b}): {got}, model {expected}"
        return got

    async def both_read(self, address):
        expected = self.model.read_reg(address)
        got = await self.read(address)
        assert got == expected, f"read 0x{address:03x}: 0x{got[0]:x} {got[1]}, model 0x{expected[0]:x} {expected[1]}"
        return got[0]

    async def open_set(self):
        """One block set opened by the ingest on the bank that it gives new sets."""
        self.dut.ingest_bset_bank.value = int(self.dut.ingest_bank_next.value)
        await self.pulse("ingest_bset_start")

    async def pulse(self, name, value=1, cycles=1):
        getattr(self.dut, name).value = value
        await ClockCycles(self.dut.clk, cycles)
        getattr(self.dut, name).value = 0


def plain_registers():
    return [address for name, address in ADDRESS.items() if name not in ("RING_HEAD",)]


@cocotb.test()
async def reset_values_and_first_access(dut):
    """Every register reads its reset value, starting with a read in the first clock after reset."""
    bench = RegsBench(dut)
    await bench.start()
    await bench.both_read(ADDRESS["ID"])
    for address in plain_registers():
        await bench.both_read(address)
    assert not dut.irq.value
    assert int(dut.regs_active_beams.value) == BUILD.beams
    assert int(dut.regs_active_trials.value) == BUILD.trials
    assert int(dut.regs_thr_bank0.value) == int(dut.regs_thr_bank1.value) == (
        0xA00 | 0x1400 << 20 | 16 << 40 | 3 << 56 | 3 << 60 | 16 << 64)


@cocotb.test()
async def access_rules(dut):
    """Unmapped and read-only addresses, idle-only registers, ranges and partial strobes."""
    bench = RegsBench(dut)
    await bench.start()
    for address in (0x044, 0x04C, 0x060, 0x098, 0x0B8, 0x160, 0x3FC, gd_address(4), coef_address(0, 16),
                    coef_address(4, 0), 0xC00, 0xFFC):
        await bench.both_read(address)
        await bench.both_write(address, 1)
    for name in ("ID", "SIZE0", "STATUS", "RING_HEAD", "CNT_GAP"):
        await bench.both_write(ADDRESS[name], 0xFFFFFFFF)
        await bench.both_read(ADDRESS[name])

    for value in (3 | 16 << 16, 2 | 17 << 16, 0 | 4 << 16, 1 | 0 << 16, 2 | 16 << 16, 1 | 4 << 16):
        await bench.both_write(ADDRESS["ACTIVE"], value)
        await bench.both_read(ADDRESS["ACTIVE"])
    assert int(dut.regs_active_beams.value) == 1 and int(dut.regs_active_trials.value) == 4
    for value in (1, (1 << 20) + 1, 0x1FFFFF, 1 << 20, 2, 0):
        await bench.both_write(ADDRESS["RING_SIZE"], value)
    for name in ("EPOCH", "CTX_BASE_LO", "CTX_BASE_HI", "RING_BASE_LO", "RING_BASE_HI"):
        await bench.both_write(ADDRESS[name], 0xFFFFFFFF)
        await bench.both_read(ADDRESS[name])

    # Partial strobes merge with the current value
    await bench.both_write(ADDRESS["CTX_BASE_HI"], 0x11223344, strb=0b0100)
    await bench.both_write(ADDRESS["CTX_BASE_LO"], 0x12345678, strb=0b0010)
    await bench.both_write(ADDRESS["EPOCH"], 0xABCD, strb=0b0001)
    await bench.both_write(ADDRESS["DET0"], 0xFFFFFFFF, strb=0b1100)
    await bench.both_write(ADDRESS["CTRL"], 0x1, strb=0b0010)
    for name in ("CTX_BASE_HI", "CTX_BASE_LO", "EPOCH", "DET0", "STATUS"):
        await bench.both_read(ADDRESS[name])
    assert int(dut.regs_ctx_base.value) == bench.model.ctx_base
    assert int(dut.regs_epoch.value) == bench.model.epoch

    # Enabled: idle-only registers refuse, the active threshold bank refuses
    await bench.both_write(ADDRESS["CTRL"], 0x1)
    assert dut.regs_enable.value
    for name in ("EPOCH", "ACTIVE", "CTX_BASE_LO", "CTX_BASE_HI", "RING_BASE_LO", "RING_BASE_HI",
                 "RING_SIZE"):
        await bench.both_write(ADDRESS[name], 0)
    await bench.both_write(ADDRESS["DET0"], 0x123)
    await bench.both_write(ADDRESS["TRIG1"], 0x456)
    for name in ("STATUS", "CTRL", "DET0", "TRIG1", "ACTIVE", "EPOCH"):
        await bench.both_read(ADDRESS[name])


@cocotb.test()
async def coefficient_window_and_idle_swap(dut):
    """The window writes and reads the inactive bank, partial strobes merge, and an idle swap is immediate."""
    rng = random.Random(21)
    bench = RegsBench(dut)
    await bench.start()
    written = {}
    for _ in range(24):
        template, tap = rng.randrange(BUILD.templates), rng.randrange(BUILD.taps)
        value = rng.getrandbits(12)
        await bench.both_write(coef_address(template, tap), value)
        written[(template, tap)] = value
    for template in range(BUILD.templates):
        await bench.both_write(gd_address(template), rng.getrandbits(16))
    await bench.both_write(coef_address(1, 3), 0xABC)
    await bench.both_write(coef_address(1, 3), 0x512, strb=0b0010)
    await bench.both_write(coef_address(2, 5), 0x7FF, strb=0b0001)
    await bench.both_write(gd_address(1), 0x1FF, strb=0b0010)
    for (template, tap) in list(written) + [(1, 3), (2, 5)]:
        await bench.both_read(coef_address(template, tap))
    for template in range(BUILD.templates):
        await bench.both_read(gd_address(template))
    assert bench.window.words[(1, 3 | 1 << 5)] == 0x5BC
    assert all(bank == 1 for bank, _ in bench.window.words)

    # Idle swap: the written bank becomes active and the window shows the other one
    await bench.both_write(ADDRESS["CTRL"], 0x2)
    assert dut.regs_bank_next.value == 1
    for name in ("STATUS", "CTRL"):
        await bench.both_read(ADDRESS[name])
    await bench.both_read(coef_address(1, 3))
    await bench.both_write(coef_address(0, 0), 0x123)
    assert bench.window.words[(0, 0)] == 0x123
    await bench.both_write(ADDRESS["DET1"], 0x800)
    await bench.both_write(ADDRESS["CTRL"], 0x1)
    await bench.both_write(ADDRESS["DET1"], 0x900)
    await bench.both_write(ADDRESS["DET0"], 0x900)
    await bench.both_read(ADDRESS["DET1"])
    await bench.both_read(ADDRESS["DET0"])


@cocotb.test()
async def swap_waits_for_the_old_sets(dut):
    """A swap under traffic stays pending, refusing bank writes, until every set on the old bank has sent its list."""
    bench = RegsBench(dut)
    await bench.start()
    assert await bench.write(ADDRESS["CTRL"], 0x1) == "OKAY"
    await bench.open_set()
    await bench.open_set()
    assert await bench.write(ADDRESS["CTRL"], 0x3) == "OKAY"
    status, _ = await bench.read(ADDRESS["STATUS"])
    assert status & 0x6 == 0x6, hex(status)
    assert dut.regs_bank_next.value == 1
    assert await bench.write(ADDRESS["DET0"], 1) == "SLVERR"
    assert await bench.write(ADDRESS["DET1"], 1) == "SLVERR"
    assert await bench.write(coef_address(0, 0), 1) == "SLVERR"

    # A second request while pending is ignored, and a set on the new bank does not hold the swap
    assert await bench.write(ADDRESS["CTRL"], 0x3) == "OKAY"
    assert dut.regs_bank_next.value == 1
    await bench.open_set()
    assert dut.ingest_bset_bank.value == 1
    dut.out_set_bank.value = 0
    await bench.pulse("out_set_done")
    status, _ = await bench.read(ADDRESS["STATUS"])
    assert status & 0x6 == 0x6, hex(status)
    await bench.pulse("out_set_done")
    status, _ = await bench.read(ADDRESS["STATUS"])
    assert status & 0x6 == 0x2, hex(status)
    assert await bench.write(ADDRESS["DET0"], 0x321) == "OKAY"
    assert await bench.write(ADDRESS["DET1"], 0x321) == "SLVERR"
    assert await bench.write(coef_address(0, 0), 0x5) == "OKAY"
    assert bench.window.words[(0, 0)] == 0x5
    assert (int(dut.regs_thr_bank0.value) & 0xFFFFF) == 0x321


@cocotb.test()
async def swap_waits_for_the_ingest(dut):
    """A swap stays pending until the ingest shows the new bank, and a set that it opens on the old bank meanwhile holds it."""
    bench = RegsBench(dut)
    await bench.start()
    assert await bench.write(ADDRESS["CTRL"], 0x1) == "OKAY"
    bench.ingest.hold = True
    assert await bench.write(ADDRESS["CTRL"], 0x3) == "OKAY"
    await ClockCycles(dut.clk, 20)
    status, _ = await bench.read(ADDRESS["STATUS"])
    assert status & 0x6 == 0x6, f"STATUS {status:#x}: the swap settled before the ingest took up the new bank"

    # The ingest opens one more set on the old bank, then takes up the new one in the same clock
    dut.ingest_bset_bank.value = 0
    dut.ingest_bset_start.value = 1
    bench.ingest.hold = False
    await ClockCycles(dut.clk, 1)
    dut.ingest_bset_start.value = 0
    await ClockCycles(dut.clk, 20)
    status, _ = await bench.read(ADDRESS["STATUS"])
    assert status & 0x6 == 0x6, f"STATUS {status:#x}: the swap settled with a set of the old bank open"
    assert await bench.write(ADDRESS["DET0"], 0x10) == "SLVERR"

    dut.out_set_bank.value = 0
    await bench.pulse("out_set_done")
    status, _ = await bench.read(ADDRESS["STATUS"])
    assert status & 0x6 == 0x2, f"STATUS {status:#x}: the swap did not settle once the old set sent its list"
    assert await bench.write(ADDRESS["DET0"], 0x10) == "OKAY"


@cocotb.test()
async def ring_tail_and_interrupts(dut):
    """Tail moves are checked against the fill, ring writes reset the pointers, and interrupts follow their enables."""
    bench = RegsBench(dut)
    await bench.start()
    assert await bench.write(ADDRESS["RING_BASE_LO"], 0x1000) == "OKAY"
    assert await bench.write(ADDRESS["RING_SIZE"], 8) == "OKAY"
    assert bench.ring_resets == 2
    assert int(dut.regs_ring_base.value) == 0x1000 and int(dut.regs_ring_size.value) == 8

    dut.out_ring_head.value = 5
    await ClockCycles(dut.clk, 2)
    for value, expected in ((6, "SLVERR"), (8, "SLVERR"), (5, "OKAY"), (3, "SLVERR"), (5, "OKAY")):
        assert await bench.write(ADDRESS["RING_TAIL"], value) == expected, value
    dut.out_ring_head.value = 1 << 20 | 2
    await ClockCycles(dut.clk, 2)
    for value, expected in ((1 << 20 | 3, "SLVERR"), (1 << 20 | 1, "OKAY"), (1 << 20 | 2, "OKAY"),
                            (1 << 20 | 3, "SLVERR")):
        assert await bench.write(ADDRESS["RING_TAIL"], value) == expected, hex(value)
    assert (await bench.read(ADDRESS["RING_TAIL"]))[0] == 1 << 20 | 2
    assert (await bench.read(ADDRESS["RING_HEAD"]))[0] == 1 << 20 | 2
    assert await bench.write(ADDRESS["RING_SIZE"], 8) == "OKAY"
    assert (await bench.read(ADDRESS["RING_TAIL"]))[0] == 0

    # Interrupts
    assert await bench.write(ADDRESS["IRQ_ENABLE"], 0x3F) == "OKAY"
    sources = [("out_irq_list", 0), ("out_cnt_list_drop", 1), ("out_cnt_trig_drop", 2),
               ("ctx_cnt_axi_err", 3), ("out_cnt_axi_err", 3), ("time_cnt_gap", 4)]
    for name, bit in sources:
        await bench.pulse(name)
        await RisingEdge(dut.clk)
        assert dut.irq.value, name
        assert (await bench.read(ADDRESS["IRQ_STATUS"]))[0] == 1 << bit, name
        assert await bench.write(ADDRESS["IRQ_STATUS"], 1 << bit) == "OKAY"
        assert (await bench.read(ADDRESS["IRQ_STATUS"]))[0] == 0, name
        assert not dut.irq.value
    assert await bench.write(ADDRESS["IRQ_ENABLE"], 0x3E) == "OKAY"
    await bench.pulse("out_irq_list")
    await ClockCycles(dut.clk, 2)
    assert (await bench.read(ADDRESS["IRQ_STATUS"]))[0] == 1
    assert not dut.irq.value


@cocotb.test()
async def counters_count_saturate_and_clear(dut):
    """Every counter adds its events and amounts, saturates, and clears on request."""
    rng = random.Random(22)
    bench = RegsBench(dut)
    await bench.start()
    expected = {name: 0 for name in COUNTERS}
    for _ in range(300):
        name = rng.choice(COUNTERS)
        if name in AMOUNT_INPUTS:
            signal, most = AMOUNT_INPUTS[name]
            amount = rng.randint(0, most)
            getattr(dut, signal).value = amount
        else:
            signal, amount = PULSE_INPUTS[name], 1
            getattr(dut, signal).value = 1
        expected[name] += amount
        await RisingEdge(dut.clk)
        getattr(dut, signal).value = 0
    await ClockCycles(dut.clk, 2)
    for name in COUNTERS:
        assert (await bench.read(ADDRESS[name]))[0] == expected[name], name

    # Saturation: bring one counter near the top through its own input
    dut.ingest_cnt_missing.value = 2047
    top = (1 << 32) - 1
    dut.u_regs_count.counter[6].value = top - 3000
    await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 3)
    dut.ingest_cnt_missing.value = 0
    assert (await bench.read(ADDRESS["CNT_MISSING"]))[0] == top

    assert await bench.write(ADDRESS["CTRL"], 0x11) == "OKAY"
    for name in COUNTERS:
        assert (await bench.read(ADDRESS[name]))[0] == 0, name
    assert (await bench.read(ADDRESS["CTRL"]))[0] == 1


@cocotb.test()
async def disable_drains_flushes_and_goes_idle(dut):
    """Clearing enable waits for every unit, flushes the clustering, then reports idle."""
    bench = RegsBench(dut)
    await bench.start()
    assert await bench.write(ADDRESS["IRQ_ENABLE"], 0x20) == "OKAY"
    assert await bench.write(ADDRESS["CTRL"], 0x1) == "OKAY"
    assert (await bench.read(ADDRESS["STATUS"]))[0] == 0x8

    dut.dec_idle.value = 0
    assert await bench.write(ADDRESS["CTRL"], 0x0) == "OKAY"
    await ClockCycles(dut.clk, 30)
    assert not dut.regs_flush.value
    assert (await bench.read(ADDRESS["STATUS"]))[0] & 0x1 == 0

    dut.dec_idle.value = 1
    await ClockCycles(dut.clk, 10)
    assert dut.regs_flush.value
    dut.topk_idle.value = 0
    await bench.pulse("clus_flush_done")
    await ClockCycles(dut.clk, 3)
    assert not dut.regs_flush.value
    assert (await bench.read(ADDRESS["STATUS"]))[0] & 0x1 == 0
    dut.topk_idle.value = 1
    await ClockCycles(dut.clk, 10)
    assert (await bench.read(ADDRESS["STATUS"]))[0] == 0x1
    assert (await bench.read(ADDRESS["IRQ_STATUS"]))[0] == 0x20
    assert dut.irq.value
    assert await bench.write(ADDRESS["EPOCH"], 7) == "OKAY"

    # Enabling again clears idle
    assert await bench.write(ADDRESS["CTRL"], 0x1) == "OKAY"
    assert (await bench.read(ADDRESS["STATUS"]))[0] == 0x8


@cocotb.test()
async def flush_waits_for_four_quiet_clocks(dut):
    """A unit that is idle for fewer than four clocks in a row does not start the flush."""
    bench = RegsBench(dut)
    await bench.start()
    assert await bench.write(ADDRESS["CTRL"], 0x1) == "OKAY"
    dut.dec_idle.value = 0
    assert await bench.write(ADDRESS["CTRL"], 0x0) == "OKAY"
    await ClockCycles(dut.clk, 10)

    # idle blips of one to three clocks
    for quiet in (1, 2, 3):
        dut.dec_idle.value = 1
        for _ in range(quiet):
            await RisingEdge(dut.clk)
            assert not dut.regs_flush.value, f"flush after {quiet} quiet clocks"
        dut.dec_idle.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
            assert not dut.regs_flush.value, f"flush after a blip of {quiet} quiet clocks"

    # a steady idle starts it
    dut.dec_idle.value = 1
    await ClockCycles(dut.clk, 10)
    assert dut.regs_flush.value


# Coincidence registers and counters of the register table, with the small build's values
COIN = {"COIN_CTRL": 0x050, "COIN_TIME": 0x054, "COIN_TRIAL": 0x058, "COIN_BEAMS": 0x05C}
COIN_RESET = {"COIN_CTRL": 0, "COIN_TIME": 16, "COIN_TRIAL": 2, "COIN_BEAMS": 1}
COIN_COUNTERS = {"CNT_COIN_FLAG": 0x150, "CNT_COIN_DROP": 0x154, "CNT_COIN_VETO": 0x158,
                 "CNT_COIN_PARTIAL": 0x15C}


async def coin_values(bench):
    values = {}
    for name, address in COIN.items():
        values[name] = await bench.read(address)
    return values


def coin_outputs(dut):
    return {"COIN_CTRL": int(dut.regs_coin_mode.value) | int(dut.regs_coin_veto.value) << 4,
            "COIN_TIME": int(dut.regs_coin_time.value), "COIN_TRIAL": int(dut.regs_coin_trial.value),
            "COIN_BEAMS": int(dut.regs_coin_beams.value)}


@cocotb.test()
async def coin_registers_reset_fields_and_ranges(dut):
    """The coincidence registers reset to the table's values, keep only their fields and refuse values out of range."""
    bench = RegsBench(dut)
    await bench.start()
    assert await coin_values(bench) == {name: (value, "OKAY") for name, value in COIN_RESET.items()}
    assert coin_outputs(dut) == COIN_RESET
    for name, address in COIN_COUNTERS.items():
        assert await bench.read(address) == (0, "OKAY"), name

    # Fields only
    assert await bench.write(COIN["COIN_CTRL"], 0xFFFFFFF1) == "OKAY"
    assert await bench.write(COIN["COIN_TIME"], 0xFFFF1234) == "OKAY"
    assert await bench.write(COIN["COIN_TRIAL"], 0xFFFFFFFF) == "OKAY"
    assert await coin_values(bench) == {"COIN_CTRL": (0x11, "OKAY"), "COIN_TIME": (0x1234, "OKAY"),
                                        "COIN_TRIAL": (0x3FF, "OKAY"), "COIN_BEAMS": (1, "OKAY")}
    assert coin_outputs(dut) == {"COIN_CTRL": 0x11, "COIN_TIME": 0x1234, "COIN_TRIAL": 0x3FF, "COIN_BEAMS": 1}

    # Mode 3 and beams outside 1 to beams - 1 are refused and change nothing
    for value in (0x3, 0x13):
        assert await bench.write(COIN["COIN_CTRL"], value) == "SLVERR", hex(value)
    assert await bench.read(COIN["COIN_CTRL"]) == (0x11, "OKAY")
    assert await bench.write(COIN["COIN_CTRL"], 0x2) == "OKAY"
    assert await bench.read(COIN["COIN_CTRL"]) == (0x2, "OKAY")
    for value in (0, BUILD.beams, 7, 8, 15):
        assert await bench.write(COIN["COIN_BEAMS"], value) == "SLVERR", value
    assert await bench.read(COIN["COIN_BEAMS"]) == (1, "OKAY")
    assert await bench.write(COIN["COIN_BEAMS"], BUILD.beams - 1) == "OKAY"

    # Partial strobes merge with the current value
    assert await bench.write(COIN["COIN_TIME"], 0xAB00, strb=0b0010) == "OKAY"
    assert await bench.read(COIN["COIN_TIME"]) == (0xAB34, "OKAY")
    assert await bench.write(COIN["COIN_CTRL"], 0x00, strb=0b0001) == "OKAY"
    assert coin_outputs(dut)["COIN_CTRL"] == 0

    # Counters are read-only
    for address in COIN_COUNTERS.values():
        assert await bench.write(address, 5) == "SLVERR"


@cocotb.test()
async def coin_registers_only_while_idle(dut):
    """Writes to the coincidence registers are refused unless idle, during the drain as well."""
    bench = RegsBench(dut)
    await bench.start()
    assert await bench.write(ADDRESS["CTRL"], 0x1) == "OKAY"
    writes = {"COIN_CTRL": 0x11, "COIN_TIME": 99, "COIN_TRIAL": 7, "COIN_BEAMS": 1}
    for name, value in writes.items():
        assert await bench.write(COIN[name], value) == "SLVERR", name
    assert await coin_values(bench) == {name: (value, "OKAY") for name, value in COIN_RESET.items()}

    # Draining: the enable is clear but the block is not yet idle
    dut.dec_idle.value = 0
    assert await bench.write(ADDRESS["CTRL"], 0x0) == "OKAY"
    for name, value in writes.items():
        assert await bench.write(COIN[name], value) == "SLVERR", name
    assert coin_outputs(dut) == COIN_RESET

    dut.dec_idle.value = 1
    await with_timeout(wait_for(dut, dut.regs_flush), WATCHDOG_NS, "ns")
    await bench.pulse("clus_flush_done")
    await with_timeout(wait_for(dut, dut.u_regs_ctrl.regs_idle), WATCHDOG_NS, "ns")
    for name, value in writes.items():
        assert await bench.write(COIN[name], value) == "OKAY", name
    assert coin_outputs(dut) == writes


async def wait_for(dut, signal):
    await RisingEdge(dut.clk)
    while not signal.value:
        await RisingEdge(dut.clk)


@cocotb.test()
async def coin_counters_count_saturate_and_clear(dut):
    """The coincidence counters add their amounts and pulses, saturate and clear with CTRL[4]."""
    rng = random.Random(23)
    bench = RegsBench(dut)
    await bench.start()
    expected = dict.fromkeys(COIN_COUNTERS, 0)
    for _ in range(200):
        name = rng.choice(list(COIN_COUNTERS))
        if name in ("CNT_COIN_FLAG", "CNT_COIN_DROP"):
            signal, amount = AMOUNT_INPUTS[name][0], rng.randint(0, 255)
        else:
            signal, amount = PULSE_INPUTS[name], 1
        getattr(dut, signal).value = amount
        expected[name] += amount
        await RisingEdge(dut.clk)
        getattr(dut, signal).value = 0
    await ClockCycles(dut.clk, 2)
    for name, address in COIN_COUNTERS.items():
        assert await bench.read(address) == (expected[name], "OKAY"), name
    assert all(expected.values())

    # Saturation of the flagged count from its own input
    top = (1 << 32) - 1
    dut.u_regs_count.counter[20].value = top - 300
    await RisingEdge(dut.clk)
    dut.coin_cnt_flag.value = 255
    await ClockCycles(dut.clk, 3)
    dut.coin_cnt_flag.value = 0
    assert await bench.read(COIN_COUNTERS["CNT_COIN_FLAG"]) == (top, "OKAY")

    assert await bench.write(ADDRESS["CTRL"], 0x10) == "OKAY"
    for name, address in COIN_COUNTERS.items():
        assert await bench.read(address) == (0, "OKAY"), name


@cocotb.test()
async def coin_drain_follows_the_units_ahead(dut):
    """The coincidence drain rises once the units ahead of the stage settle, and idle waits for the stage."""
    bench = RegsBench(dut)
    await bench.start()
    assert await bench.write(ADDRESS["CTRL"], 0x1) == "OKAY"
    assert not dut.regs_coin_drain.value

    # Running with every unit idle never drains
    await ClockCycles(dut.clk, 20)
    assert not dut.regs_coin_drain.value

    # The stage and the ring writer behind it hold lists; a unit ahead is busy at the disable
    dut.coin_idle.value = 0
    dut.out_idle.value = 0
    dut.topk_idle.value = 0
    assert await bench.write(ADDRESS["CTRL"], 0x0) == "OKAY"
    await ClockCycles(dut.clk, 20)
    assert not dut.regs_coin_drain.value and not dut.regs_flush.value

    # Fewer than four quiet clocks ahead do not start it
    dut.topk_idle.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert not dut.regs_coin_drain.value
    dut.topk_idle.value = 0
    await ClockCycles(dut.clk, 5)
    assert not dut.regs_coin_drain.value

    dut.topk_idle.value = 1
    await ClockCycles(dut.clk, 8)
    assert dut.regs_coin_drain.value
    assert not dut.regs_flush.value, "flush started while the coincidence stage held lists"
    assert (await bench.read(ADDRESS["STATUS"]))[0] & 0x1 == 0

    # The stage empties and the flush follows; the drain holds through the flush lists
    dut.coin_idle.value = 1
    dut.out_idle.value = 1
    await with_timeout(wait_for(dut, dut.regs_flush), WATCHDOG_NS, "ns")
    assert dut.regs_coin_drain.value
    dut.clus_idle.value = 0
    dut.coin_idle.value = 0
    await bench.pulse("clus_flush_done")
    await ClockCycles(dut.clk, 10)
    assert dut.regs_coin_drain.value
    assert (await bench.read(ADDRESS["STATUS"]))[0] & 0x1 == 0
    dut.clus_idle.value = 1
    await ClockCycles(dut.clk, 10)
    assert dut.regs_coin_drain.value
    assert (await bench.read(ADDRESS["STATUS"]))[0] & 0x1 == 0, "idle while the coincidence stage held lists"

    dut.coin_idle.value = 1
    await with_timeout(wait_for(dut, dut.u_regs_ctrl.regs_idle), WATCHDOG_NS, "ns")
    await RisingEdge(dut.clk)
    assert not dut.regs_coin_drain.value
    assert (await bench.read(ADDRESS["STATUS"]))[0] == 0x1


@cocotb.test()
async def flush_follows_the_coin_drain(dut):
    """With every unit idle long before the disable, the coincidence drain still comes before the flush."""
    bench = RegsBench(dut)
    await bench.start()
    assert await bench.write(ADDRESS["CTRL"], 0x1) == "OKAY"
    await ClockCycles(dut.clk, 20)
    assert await bench.write(ADDRESS["CTRL"], 0x0) == "OKAY"
    for _ in range(40):
        await RisingEdge(dut.clk)
        if dut.regs_flush.value:
            break
    assert dut.regs_flush.value, "no flush after the disable"
    assert dut.regs_coin_drain.value, "flush before the coincidence drain"
