"""FDMT front end registers against the register rules of the interface specification."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

WATCHDOG_NS = 400000
RESPONSE = {AxiResp.OKAY: "OKAY", AxiResp.SLVERR: "SLVERR"}

# Build sizes and capacities
BUILDS = {
    "small": dict(large=0, beams=2, channels=64, trials=16, block=256, levels=3, subbands=8, cache=40,
                  rows_cap=[80, 48, 32, 32]),
    "large": dict(large=1, beams=8, channels=1024, trials=1024, block=1024, levels=4, subbands=64, cache=144,
                  rows_cap=[2064, 1552, 1296, 1168, 1104]),
}
BUILD = dict(BUILDS["small"])

ADDRESS = {
    "ID": 0x000, "SIZE0": 0x004, "SIZE1": 0x008, "SIZE2": 0x00C, "CTRL": 0x010, "STATUS": 0x014,
    "ACTIVE": 0x018, "OUT_OFFSET": 0x01C, "OUT_SHIFT": 0x020, "FILL": 0x024, "BASE_LO": 0x028,
    "BASE_HI": 0x02C, "PLAN_INDEX": 0x030, "PLAN_DATA": 0x034, "PLAN_WINDOW": 0x038,
    "IRQ_ENABLE": 0x060, "IRQ_STATUS": 0x064,
}
COUNTERS = ["CNT_SPECTRA", "CNT_RESTART", "CNT_GAP", "CNT_SHORT", "CNT_LONG", "CNT_RANGE", "CNT_DISCARD",
            "CNT_OVERFLOW", "CNT_SETS", "CNT_DROP_RESTART", "CNT_DROP_SWAP", "CNT_DROP_OVERTAKE",
            "CNT_DROP_ERROR", "CNT_DROP_DISABLE", "CNT_SATURATE", "CNT_PLAN_ERR", "CNT_AXI_WERR", "CNT_AXI_RERR"]

# Event inputs of the unit, the counter each adds to and the interrupt bit it sets
PULSES = {
    "in_cnt_spectra": ("CNT_SPECTRA", None), "in_cnt_restart": ("CNT_RESTART", None),
    "in_cnt_gap": ("CNT_GAP", None), "in_cnt_short": ("CNT_SHORT", None), "in_cnt_long": ("CNT_LONG", None),
    "in_cnt_range": ("CNT_RANGE", None), "in_cnt_discard": ("CNT_DISCARD", None),
    "in_cnt_overflow": ("CNT_OVERFLOW", 4), "sum_cnt_sets": ("CNT_SETS", None),
    "sum_cnt_drop_restart": ("CNT_DROP_RESTART", 3), "sum_cnt_drop_swap": ("CNT_DROP_SWAP", 3),
    "sum_cnt_drop_overtake": ("CNT_DROP_OVERTAKE", 3), "sum_cnt_drop_error": ("CNT_DROP_ERROR", 3),
    "sum_cnt_drop_disable": ("CNT_DROP_DISABLE", 3), "sum_cnt_saturate": ("CNT_SATURATE", None),
    "sum_cnt_plan_err": ("CNT_PLAN_ERR", None), "turn_cnt_werr": ("CNT_AXI_WERR", 1),
    "sum_cnt_rerr": ("CNT_AXI_RERR", 2),
}
IDLE_INPUTS = ("in_idle", "tree_idle", "turn_idle", "sum_idle", "out_idle")
IDLE_ONLY = ("ACTIVE", "OUT_OFFSET", "OUT_SHIFT", "FILL", "BASE_LO", "BASE_HI", "PLAN_INDEX", "PLAN_WINDOW")
IRQ_PLAN, IRQ_WERR, IRQ_RERR, IRQ_DROP, IRQ_OVERFLOW, IRQ_IDLE = range(6)


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


def setup_build():
    for level in range(BUILD["levels"] + 1):
        ADDRESS[f"PLAN_ROWS{level}"] = 0x040 + 4 * level
    for number, name in enumerate(COUNTERS):
        ADDRESS[name] = 0x100 + 4 * number
    for word in range(BUILD["channels"] // 32):
        ADDRESS[f"MASK{word}"] = 0x400 + 4 * word


def unmapped():
    levels = BUILD["levels"]
    words = BUILD["channels"] // 32
    return [0x03C, 0x040 + 4 * (levels + 1), 0x05C, 0x068, 0x0FC, 0x148, 0x1FC, 0x3FC, 0x400 + 4 * words, 0xFFC]


class SpecRegisters:
    """The register file as the interface specification describes it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {"CTRL": 0, "ACTIVE": BUILD["trials"] << 16 | BUILD["beams"], "OUT_OFFSET": 0,
                       "OUT_SHIFT": 0, "FILL": 0, "BASE_LO": 0, "BASE_HI": 0, "PLAN_INDEX": 0, "PLAN_WINDOW": 0,
                       "IRQ_ENABLE": 0, "IRQ_STATUS": 0}
        for level in range(BUILD["levels"] + 1):
            self.values[f"PLAN_ROWS{level}"] = 0
        self.counters = {name: 0 for name in COUNTERS}
        self.status_sticky = 0
        self.units_idle = True
        self.pending = 0
        self.bank = 0
        self.plan_writes = []
        self.masks = [[0] * (BUILD["channels"] // 32) for _ in range(2)]

    def idle_changed(self, was_idle):
        if self.idle and not was_idle:
            self.values["IRQ_STATUS"] |= 1 << IRQ_IDLE

    @property
    def enabled(self):
        return self.values["CTRL"] & 1

    @property
    def idle(self):
        return not self.enabled and self.units_idle

    def name_of(self, address):
        for name, at in ADDRESS.items():
            if at == address & 0xFFC:
                return name
        return None

    def plan_fits(self):
        rows_ok = all(0 < self.values[f"PLAN_ROWS{level}"] <= BUILD["rows_cap"][level]
                      for level in range(BUILD["levels"] + 1))
        return rows_ok and 0 < self.values["PLAN_WINDOW"] <= BUILD["cache"]

    def plan_entry_ok(self, value):
        table = self.values["PLAN_INDEX"] >> 16 & 0xF
        entry = self.values["PLAN_INDEX"] & 0xFFFF
        ratio = value & 0x1FFFF
        rows = value >> 17 & 0x7FF
        if table == 0:
            return entry < BUILD["channels"] and 1 <= (value & 7) <= 4
        if 1 <= table <= BUILD["levels"]:
            return (entry < BUILD["channels"] >> table and ratio <= 65536
                    and 1 <= rows <= 258 - (1 << table))
        if table in (8, 9):
            return entry < BUILD["subbands"] and ratio <= 65536
        return False

    def read(self, address):
        name = self.name_of(address)
        if name is None:
            return 0, "SLVERR"
        if name == "ID":
            return 0x4644 << 16 | BUILD["large"] << 8 | 1, "OKAY"
        if name == "SIZE0":
            return BUILD["channels"] << 8 | BUILD["beams"], "OKAY"
        if name == "SIZE1":
            return BUILD["block"] << 16 | BUILD["trials"], "OKAY"
        if name == "SIZE2":
            return BUILD["cache"] << 16 | BUILD["subbands"] << 8 | BUILD["levels"], "OKAY"
        if name == "CTRL":
            return self.enabled | self.pending << 1, "OKAY"
        if name == "STATUS":
            return (int(self.idle) | self.bank << 1 | self.pending << 2 | self.enabled << 3
                    | self.status_sticky), "OKAY"
        if name == "PLAN_DATA":
            return 0, "OKAY"
        if name in self.counters:
            return self.counters[name], "OKAY"
        if name.startswith("MASK"):
            return self.masks[1 - self.bank][int(name[4:])], "OKAY"
        return self.values[name], "OKAY"

    def write(self, address, data, strb):
        """Response of a write, and its effect, against the state at the accepting edge."""
        was_idle = self.idle
        response = self.write_rules(address, data, strb)
        self.idle_changed(was_idle)
        return response

    def write_rules(self, address, data, strb):
        name = self.name_of(address)
        if name is None or name in ("ID", "SIZE0", "SIZE1", "SIZE2", "STATUS") or name in self.counters:
            return "SLVERR"
        mask = strobe_mask(strb)
        if name == "IRQ_STATUS":
            self.values[name] &= ~(data & mask)
            return "OKAY"
        if name.startswith("MASK"):
            if self.pending:
                return "SLVERR"
            inactive = self.masks[1 - self.bank]
            word = int(name[4:])
            inactive[word] = (inactive[word] & ~mask) | (data & mask)
            return "OKAY"
        if name == "CTRL":
            if not strb & 1:
                return "OKAY"
            if data & 1 and not self.enabled:
                if not self.plan_fits():
                    self.status_sticky |= 1 << 4
                    self.values["IRQ_STATUS"] |= 1 << IRQ_PLAN
                    return "SLVERR"
                if not self.idle:
                    return "SLVERR"
                self.status_sticky = 0
            self.values["CTRL"] = data & 1
            if data & 0x10:
                self.counters = {counter: 0 for counter in COUNTERS}
            return "OKAY"
        merged = (self.values.get(name, 0) & ~mask) | (data & mask)
        if name == "IRQ_ENABLE":
            self.values[name] = merged & 0x3F
            return "OKAY"
        if not self.idle:
            return "SLVERR"
        if name == "PLAN_DATA":
            value = data & mask
            if not self.plan_entry_ok(value):
                return "SLVERR"
            index = self.values["PLAN_INDEX"]
            self.plan_writes.append((index >> 16 & 0xF, index & 0xFFFF, value & 0xFFFFFFF))
            self.values["PLAN_INDEX"] = (index & 0xF0000) | ((index + 1) & 0xFFFF)
            return "OKAY"
        if name == "ACTIVE":
            beams = merged & 0xF
            trials = merged >> 16 & 0x7FF
            if not (1 <= beams <= BUILD["beams"] and 1 <= trials <= BUILD["trials"]):
                return "SLVERR"
        keep = {"ACTIVE": 0x07FF000F, "OUT_OFFSET": 0xFFFFFF, "OUT_SHIFT": 0x1F, "FILL": 0xFF,
                "BASE_LO": 0xFFFFF000, "PLAN_INDEX": 0xFFFFF, "PLAN_WINDOW": 0xFFFF, "IRQ_ENABLE": 0x3F}
        if name.startswith("PLAN_ROWS"):
            keep[name] = 0xFFFF
        self.values[name] = merged & keep.get(name, 0xFFFFFFFF)
        return "OKAY"

    def event(self, counter, amount=1):
        self.counters[counter] = min(self.counters[counter] + amount, 0xFFFFFFFF)


class MaskSide:
    """The input unit's side of the mask window: two banks, reads a clock later, the pending swap."""

    def __init__(self, dut, spec):
        self.dut = dut
        self.spec = spec
        self.reset()

    def reset(self):
        self.banks = [[0] * (BUILD["channels"] // 32) for _ in range(2)]
        self.at_once = True
        self.writes = 0
        self.swaps = 0
        self.dut.in_mask_bank.value = 0
        self.dut.in_swap_pending.value = 0

    def inactive_word(self, word):
        return self.banks[1 - self.spec.bank][word]

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            write = int(dut.regs_mask_we.value)
            read = int(dut.regs_mask_re.value)
            swap = int(dut.regs_mask_swap.value)
            waddr = int(dut.regs_mask_waddr.value)
            raddr = int(dut.regs_mask_raddr.value)
            wdata = int(dut.regs_mask_wdata.value)
            wmask = strobe_mask(int(dut.regs_mask_wstrb.value))
            await RisingEdge(dut.clk)
            inactive = self.banks[1 - self.spec.bank]
            if read:
                dut.in_mask_rdata.value = inactive[raddr]
            if write:
                inactive[waddr] = (inactive[waddr] & ~wmask) | (wdata & wmask)
                self.writes += 1
            if swap:
                assert not self.spec.pending, "swap requested while pending"
                self.swaps += 1
                if self.at_once:
                    self.spec.bank ^= 1
                else:
                    self.spec.pending = 1
                dut.in_mask_bank.value = self.spec.bank
                dut.in_swap_pending.value = self.spec.pending

    async def land(self):
        """The pending swap takes effect."""
        await FallingEdge(self.dut.clk)
        self.spec.pending = 0
        self.spec.bank ^= 1
        self.dut.in_swap_pending.value = 0
        self.dut.in_mask_bank.value = self.spec.bank


class RegsBench:
    def __init__(self, dut, seed=1):
        BUILD.update(BUILDS["large" if len(dut.regs_mask_waddr) == 5 else "small"])
        setup_build()
        self.dut = dut
        self.rng = random.Random(seed)
        self.spec = SpecRegisters()
        self.mask = MaskSide(dut, self.spec)
        self.unit_idle = {name: 1 for name in IDLE_INPUTS}
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.in_mask_rdata.value = 0
        dut.in_mask_bank.value = 0
        dut.in_swap_pending.value = 0
        dut.tree_cnt_plan_err.value = 0
        for name in PULSES:
            getattr(dut, name).value = 0
        for name in IDLE_INPUTS:
            getattr(dut, name).value = 1
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.mask.run())
        cocotb.start_soon(self.watch_ports())

    async def watch_ports(self):
        """Plan writes against the model."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.regs_plan_we.value):
                got = (int(dut.regs_plan_table.value), int(dut.regs_plan_entry.value),
                       int(dut.regs_plan_data.value))
                assert self.spec.plan_writes, f"plan write {got} with none expected"
                expected = self.spec.plan_writes.pop(0)
                assert got == expected, f"plan write {got}, expected {expected}"

    async def set_idle(self, **flags):
        was_idle = self.spec.idle
        for name, value in flags.items():
            getattr(self.dut, name).value = int(value)
            self.unit_idle[name] = int(value)
        self.spec.units_idle = all(self.unit_idle.values())
        self.spec.idle_changed(was_idle)
        await RisingEdge(self.dut.clk)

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

    async def check_write(self, name_or_address, data, strb=0xF):
        address = ADDRESS.get(name_or_address, name_or_address)
        expected = self.spec.write(address, data, strb)
        got = await self.write(address, data, strb)
        assert got == expected, f"write 0x{address:03x} = 0x{data:x} (strobes {strb:04b}): {got}, expected {expected}"
        if address == ADDRESS["CTRL"]:
            # A swap request reaches the input unit a clock after the response
            await ClockCycles(self.dut.clk, 2)
        return got

    async def check_read(self, name_or_address):
        address = ADDRESS.get(name_or_address, name_or_address)
        expected = self.spec.read(address)
        got = await self.read(address)
        assert got == expected, (f"read 0x{address:03x}: 0x{got[0]:x} {got[1]}, "
                                 f"expected 0x{expected[0]:x} {expected[1]}")
        return got[0]

    async def pulse(self, name, value=1, at_falling_edge=False):
        """An event for one clock, from the next falling edge or from now when at one."""
        if not at_falling_edge:
            await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    async def load_plan_totals(self, fits=True):
        for level in range(BUILD["levels"] + 1):
            await self.check_write(f"PLAN_ROWS{level}", BUILD["rows_cap"][level] - 3 * level)
        await self.check_write("PLAN_WINDOW", BUILD["cache"] if fits else BUILD["cache"] + 1)

    def check_outputs(self):
        dut, values = self.dut, self.spec.values
        assert int(dut.regs_enable.value) == values["CTRL"] & 1
        assert int(dut.regs_active_beams.value) == values["ACTIVE"] & 0xF
        assert int(dut.regs_active_trials.value) == values["ACTIVE"] >> 16 & 0x7FF
        assert int(dut.regs_out_offset.value) == values["OUT_OFFSET"]
        assert int(dut.regs_out_shift.value) == values["OUT_SHIFT"]
        assert int(dut.regs_fill.value) == values["FILL"]
        assert int(dut.regs_base.value) == values["BASE_HI"] << 32 | values["BASE_LO"]
        assert int(dut.irq.value) == int(values["IRQ_STATUS"] & values["IRQ_ENABLE"] != 0)


async def read_everything(bench):
    for name in ADDRESS:
        await bench.check_read(name)
    bench.check_outputs()


@cocotb.test()
async def test_reset_values_and_map(dut):
    """The first read right after reset, every reset value, unmapped and read-only addresses."""
    bench = RegsBench(dut)
    await bench.start()
    await bench.check_read("STATUS")
    await read_everything(bench)
    assert not int(dut.irq.value)
    for address in unmapped():
        await bench.check_read(address)
        await bench.check_write(address, 0xFFFFFFFF)
    for name in ("ID", "SIZE0", "SIZE1", "SIZE2", "STATUS") + tuple(COUNTERS):
        await bench.check_write(name, 0xFFFFFFFF)
    await read_everything(bench)


@cocotb.test()
async def test_write_rules(dut):
    """Idle-only registers, ranges, alignment, partial strobes and the enable while draining."""
    bench = RegsBench(dut, seed=2)
    await bench.start()
    for name in IDLE_ONLY:
        await bench.check_write(name, 0xFFFFFFFF)
    for value in (0, 0x00010001, 0x00000001, 0x00010000, BUILD["trials"] << 16 | BUILD["beams"],
                  (BUILD["trials"] + 1) << 16 | 1, 1 << 16 | (BUILD["beams"] + 1), 0x0003000F, 0x00050001):
        await bench.check_write("ACTIVE", value)
    await read_everything(bench)

    # Partial strobes merge with the current value
    await bench.check_write("BASE_LO", 0x12345678, strb=0b0010)
    await bench.check_write("OUT_OFFSET", 0xA5A5A5A5, strb=0b1100)
    await bench.check_write("FILL", 0x00000011, strb=0b0001)
    await bench.check_write("ACTIVE", 0x00000000, strb=0b0100)
    await bench.check_write("ACTIVE", 0x00020000, strb=0b0100)
    await bench.check_write("CTRL", 0x00000001, strb=0b0010)
    await read_everything(bench)

    # Each unit busy in turn refuses every idle-only register and the plan
    for flag in IDLE_INPUTS:
        await bench.set_idle(**{flag: 0})
        for name in IDLE_ONLY + ("PLAN_DATA", "PLAN_ROWS0", f"PLAN_ROWS{BUILD['levels']}"):
            await bench.check_write(name, bench.rng.getrandbits(32))
        await bench.check_read("STATUS")
        await bench.set_idle(**{flag: 1})
    await read_everything(bench)

    # Enabled: refused, and the enable refused while draining
    await bench.load_plan_totals()
    await bench.check_write("CTRL", 1)
    for name in IDLE_ONLY:
        await bench.check_write(name, 0x5A5A5A5A)
    await bench.set_idle(sum_idle=0)
    await bench.check_write("CTRL", 0)
    await bench.check_read("STATUS")
    await bench.check_write("CTRL", 0x13)
    await bench.check_write("FILL", 3)
    await bench.set_idle(sum_idle=1)
    await bench.check_read("STATUS")
    await bench.check_write("CTRL", 1)
    await bench.check_write("CTRL", 1)
    await bench.check_write("CTRL", 0)
    await read_everything(bench)


@cocotb.test()
async def test_plan_window(dut):
    """Stepped plan entries on the plan port, range refusals that keep the index, zero for missing bytes."""
    bench = RegsBench(dut, seed=3)
    await bench.start()
    rng = bench.rng
    levels = BUILD["levels"]
    cases = []
    for entry in (0, 1, BUILD["channels"] - 1):
        cases += [(0, entry, value) for value in (0, 1, 4, 5, 7, 0xFFFFFFF9, 0x12345672)]
    for level in range(1, levels + 1):
        last = (BUILD["channels"] >> level) - 1
        top = 258 - (1 << level)
        for entry in (0, last, last + 1):
            for ratio in (0, 32768, 65536, 65537):
                for rows in (0, 1, top, top + 1):
                    cases.append((level, entry, rows << 17 | ratio | rng.getrandbits(4) << 28))
    for table in (8, 9):
        for entry in (0, BUILD["subbands"] - 1, BUILD["subbands"]):
            cases += [(table, entry, value) for value in (0, 65536, 65537, 0x7FF << 17 | 1234)]
    for table in (levels + 1, 7, 10, 15):
        cases.append((table, 0, 1))
    for table, entry, value in cases:
        await bench.check_write("PLAN_INDEX", table << 16 | entry)
        await bench.check_write("PLAN_DATA", value)
        await bench.check_read("PLAN_INDEX")

    # A run of entries with the index stepping
    await bench.check_write("PLAN_INDEX", 1 << 16)
    for _ in range(BUILD["channels"] >> 1):
        await bench.check_write("PLAN_DATA", rng.randrange(1, 200) << 17 | rng.randrange(65537))
    await bench.check_read("PLAN_INDEX")
    await bench.check_write("PLAN_DATA", 1 << 17)
    await bench.check_read("PLAN_INDEX")

    # Missing bytes read as zero
    await bench.check_write("PLAN_INDEX", 8 << 16 | 2)
    await bench.check_write("PLAN_DATA", 0x00FF1234, strb=0b0011)
    await bench.check_write("PLAN_DATA", 0x00010000, strb=0b0100)
    await bench.check_write("PLAN_DATA", 0x00020000, strb=0b0100)
    await bench.check_write("PLAN_INDEX", 0x3, strb=0b0001)
    await bench.check_read("PLAN_INDEX")
    await ClockCycles(dut.clk, 4)
    assert not bench.spec.plan_writes, f"plan writes missing: {bench.spec.plan_writes}"
    await bench.check_read("PLAN_DATA")


@cocotb.test()
async def test_enable_check(dut):
    """The declared totals against the capacities, the plan bit and its interrupt, a refused write as a whole."""
    bench = RegsBench(dut, seed=4)
    await bench.start()
    await bench.check_write("IRQ_ENABLE", 0x3F)
    await bench.check_write("CTRL", 0x11)
    await read_everything(bench)
    levels = BUILD["levels"]
    for level in range(levels + 1):
        await bench.check_write(f"PLAN_ROWS{level}", BUILD["rows_cap"][level])
    await bench.check_write("PLAN_WINDOW", BUILD["cache"])
    for name, bad in [(f"PLAN_ROWS{level}", value) for level in range(levels + 1)
                      for value in (0, BUILD["rows_cap"][level] + 1)] + [("PLAN_WINDOW", 0),
                                                                        ("PLAN_WINDOW", BUILD["cache"] + 1)]:
        good = bench.spec.values[name]
        await bench.check_write(name, bad)
        await bench.pulse("in_cnt_spectra")
        bench.spec.event("CNT_SPECTRA")
        await bench.check_write("CTRL", 0x13)
        await bench.check_read("STATUS")
        await bench.check_read("CNT_SPECTRA")
        await bench.check_write("IRQ_STATUS", 1 << IRQ_PLAN)
        await bench.check_write(name, good)
    await bench.check_write("CTRL", 0x13)
    await read_everything(bench)

    # Errors stay in status until an accepted enable
    await bench.pulse("turn_cnt_werr")
    await bench.pulse("sum_cnt_rerr")
    for name in ("turn_cnt_werr", "sum_cnt_rerr"):
        counter, bit = PULSES[name]
        bench.spec.event(counter)
        bench.spec.values["IRQ_STATUS"] |= 1 << bit
    bench.spec.status_sticky |= 0x60
    await bench.check_read("STATUS")
    await bench.check_write("CTRL", 0)
    await read_everything(bench)
    await bench.check_write("CTRL", 1)
    await read_everything(bench)


@cocotb.test()
async def test_mask_window(dut):
    """Strobed writes to the inactive bank, reads through the input unit, swaps at once and pending."""
    bench = RegsBench(dut, seed=5)
    await bench.start()
    rng = bench.rng
    words = BUILD["channels"] // 32
    for word in range(words):
        await bench.check_write(f"MASK{word}", rng.getrandbits(32))
    for word in range(words):
        await bench.check_read(f"MASK{word}")
    for strb in (0b0001, 0b0110, 0b1000, 0b1100):
        await bench.check_write("MASK0", rng.getrandbits(32), strb=strb)
        await bench.check_read("MASK0")

    # Idle: the swap lands at once
    await bench.check_write("CTRL", 0x2)
    await bench.check_read("STATUS")
    for word in range(words):
        await bench.check_read(f"MASK{word}")

    # Enabled with spectra: the swap stays pending, mask writes and a second request are refused or ignored
    await bench.load_plan_totals()
    await bench.check_write("CTRL", 1)
    bench.mask.at_once = False
    await bench.check_write("CTRL", 0x3)
    await bench.check_read("CTRL")
    await bench.check_read("STATUS")
    await bench.check_write(f"MASK{words - 1}", 0xFFFFFFFF)
    await bench.check_write("CTRL", 0x3)
    assert bench.mask.swaps == 2, f"{bench.mask.swaps} swap requests reached the input unit"
    await bench.check_read(f"MASK{words - 1}")
    await bench.mask.land()
    await bench.check_read("STATUS")
    await bench.check_write(f"MASK{words - 1}", 0x5555AAAA)
    await bench.check_read(f"MASK{words - 1}")

    # A read and a write of the window at the same time: the read sees the old or the new word
    for _ in range(10):
        word = rng.randrange(words)
        value = rng.getrandbits(32)
        before = bench.mask.inactive_word(word)
        read_task = cocotb.start_soon(bench.read(0x400 + 4 * word))
        write_task = cocotb.start_soon(bench.write(0x400 + 4 * word, value))
        got = await read_task
        assert await write_task == "OKAY"
        assert got[1] == "OKAY" and got[0] in (before, value), f"mask read 0x{got[0]:x}"
        bench.spec.write(0x400 + 4 * word, value, 0xF)
        await bench.check_read(0x400 + 4 * word)
    assert bench.mask.writes == words + 4 + 1 + 10, f"{bench.mask.writes} mask writes on the port"


@cocotb.test()
async def test_counters_and_interrupts(dut):
    """Every counter event, summed plan errors, the clear against an event, saturation and interrupt bits."""
    bench = RegsBench(dut, seed=6)
    await bench.start()
    await bench.check_write("IRQ_ENABLE", 0x3F)
    rng = bench.rng
    for _ in range(300):
        await FallingEdge(dut.clk)
        for name, (counter, bit) in PULSES.items():
            fire = rng.random() < 0.3
            getattr(dut, name).value = int(fire)
            if fire:
                bench.spec.event(counter)
                if bit is not None:
                    bench.spec.values["IRQ_STATUS"] |= 1 << bit
        errors = rng.choice((0, 0, 1, 5, 15))
        dut.tree_cnt_plan_err.value = errors
        bench.spec.event("CNT_PLAN_ERR", errors)
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    for name in PULSES:
        getattr(dut, name).value = 0
    dut.tree_cnt_plan_err.value = 0
    for name in COUNTERS:
        await bench.check_read(name)
    await bench.check_read("IRQ_STATUS")
    assert bench.spec.status_sticky == 0
    bench.spec.status_sticky = 0x60
    await bench.check_read("STATUS")
    bench.check_outputs()

    # One interrupt bit cleared with its event in the same clock stays set
    clear_task = cocotb.start_soon(bench.write(ADDRESS["IRQ_STATUS"], 1 << IRQ_OVERFLOW))
    while not (int(dut.s_axil_wvalid.value) and int(dut.s_axil_awvalid.value)):
        await FallingEdge(dut.clk)
    await bench.pulse("in_cnt_overflow", at_falling_edge=True)
    assert await clear_task == "OKAY"
    bench.spec.event("CNT_OVERFLOW")
    await bench.check_read("IRQ_STATUS")
    await bench.check_write("IRQ_STATUS", 0x3F)
    bench.check_outputs()

    # The clear wins over an event in its own clock
    clear_task = cocotb.start_soon(bench.write(ADDRESS["CTRL"], 0x10))
    while not (int(dut.s_axil_wvalid.value) and int(dut.s_axil_awvalid.value)):
        await FallingEdge(dut.clk)
    await bench.pulse("sum_cnt_sets", at_falling_edge=True)
    assert await clear_task == "OKAY"
    bench.spec.counters = {name: 0 for name in COUNTERS}
    for name in COUNTERS:
        await bench.check_read(name)

    # Saturation, from a count placed just below the top
    number = COUNTERS.index("CNT_SATURATE")
    await FallingEdge(dut.clk)
    dut.u_count.counter[number].value = 0xFFFFFFFE
    dut.u_count.u_count_checker.expected[number].value = 0xFFFFFFFE
    bench.spec.counters["CNT_SATURATE"] = 0xFFFFFFFE
    for _ in range(3):
        await bench.pulse("sum_cnt_saturate")
        bench.spec.event("CNT_SATURATE")
        await bench.check_read("CNT_SATURATE")
    await bench.pulse("sum_cnt_plan_err")
    dut.tree_cnt_plan_err.value = 15
    await FallingEdge(dut.clk)
    dut.tree_cnt_plan_err.value = 0
    bench.spec.event("CNT_PLAN_ERR", 16)
    await bench.check_read("CNT_PLAN_ERR")


@cocotb.test()
async def test_random_accesses(dut):
    """Random reads and writes of every address with random strobes, unit state and channel delays."""
    bench = RegsBench(dut, seed=int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    await bench.start()
    rng = bench.rng

    # Address and data of a write reach the slave in different clocks, either one first
    def pauses(chance):
        while True:
            yield int(rng.random() < chance)

    bench.axil.write_if.aw_channel.set_pause_generator(pauses(0.5))
    bench.axil.write_if.w_channel.set_pause_generator(pauses(0.5))
    bench.axil.read_if.ar_channel.set_pause_generator(pauses(0.3))
    addresses = list(ADDRESS.values()) + unmapped()
    for _ in range(400):
        if rng.random() < 0.2:
            await bench.set_idle(**{name: int(rng.random() < 0.8) for name in IDLE_INPUTS})
        if rng.random() < 0.05:
            await bench.load_plan_totals(fits=rng.random() < 0.7)
        address = rng.choice(addresses)
        if rng.random() < 0.5:
            await bench.check_read(address)
        else:
            first = rng.randrange(4)
            last = rng.randrange(first, 4)
            strb = sum(1 << lane for lane in range(first, last + 1))
            data = rng.getrandbits(32)
            if address == ADDRESS["CTRL"]:
                data &= 0x11
            await bench.check_write(address, data, strb)
        bench.check_outputs()
    await bench.set_idle(**{name: 1 for name in IDLE_INPUTS})
    await read_everything(bench)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with writes and reads in flight: no handshake in reset, and an access in the first clock after."""
    bench = RegsBench(dut, seed=7)
    await bench.start()
    await bench.check_write("FILL", 0x12)
    await bench.check_write("IRQ_ENABLE", 0x3F)
    await bench.pulse("turn_cnt_werr")
    for delay in (0, 1, 2, 3):
        writes = [cocotb.start_soon(bench.axil.write(ADDRESS["OUT_SHIFT"], (3 + step).to_bytes(4, "little")))
                  for step in range(3)]
        reads = [cocotb.start_soon(bench.axil.read(ADDRESS["STATUS"], 4)) for _ in range(3)]
        await ClockCycles(dut.clk, delay)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        for signal in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                       "irq", "regs_enable", "regs_plan_we", "regs_mask_we", "regs_mask_re", "regs_mask_swap"):
            assert int(getattr(dut, signal).value) == 0, f"{signal} high in reset"
        for task in writes + reads:
            task.cancel()
        bench.spec.reset()
        bench.mask.reset()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await bench.check_read("OUT_SHIFT")
        await read_everything(bench)
