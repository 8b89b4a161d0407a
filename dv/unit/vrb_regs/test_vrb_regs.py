"""Ring-buffer controller registers against the register rules of the interface specification."""

import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

WATCHDOG_NS = 400000
RESPONSE = {AxiResp.OKAY: "OKAY", AxiResp.SLVERR: "SLVERR"}

# Build sizes: beams, channels, samples per packet, trigger queue, MAXP, packets read ahead
BUILDS = {
    "small": dict(large=0, beams=2, channels=16, samples=16, queue=4, maxp=8, read_ahead=4),
    "large": dict(large=1, beams=8, channels=1024, samples=64, queue=16, maxp=32, read_ahead=8),
}
BUILD = dict(BUILDS["small"])

ADDRESS = {
    "ID": 0x000, "SIZE0": 0x004, "SIZE1": 0x008, "CTRL": 0x010, "STATUS": 0x014, "EPOCH": 0x018,
    "F": 0x01C, "DATA_BASE_LO": 0x020, "DATA_BASE_HI": 0x024, "TAG_BASE_LO": 0x028,
    "TAG_BASE_HI": 0x02C, "RATIO": 0x030, "OFFSET_LO": 0x034, "OFFSET_HI": 0x038, "PRE": 0x03C,
    "POST": 0x040, "WAIT_LIMIT": 0x044, "DELAY_INDEX": 0x048, "DELAY_DATA": 0x04C,
    "IRQ_ENABLE": 0x050, "IRQ_STATUS": 0x054,
}
COUNTERS = ["CNT_PKT", "CNT_PKT_ROOM", "CNT_PKT_LATE", "CNT_PKT_GAP", "CNT_FRAMING", "CNT_PKT_IDLE",
            "CNT_TRIG", "CNT_TRIG_DROP", "CNT_DUMP", "CNT_VALID", "CNT_EXPIRED", "CNT_MISSING",
            "CNT_UNWRITTEN", "CNT_READ_ERROR", "CNT_WR_ERR", "CNT_RD_ERR", "CNT_CUT"]
for number, name in enumerate(COUNTERS):
    ADDRESS[name] = 0x100 + 4 * number

# Event inputs of the unit and what each one adds to
PULSES = {
    "wr_cnt_pkt": ["CNT_PKT"], "in_cnt_room": ["CNT_PKT_ROOM"], "in_cnt_late": ["CNT_PKT_LATE"],
    "in_cnt_gap": ["CNT_PKT_GAP"], "in_cnt_idle": ["CNT_PKT_IDLE"], "trig_cnt_queued": ["CNT_TRIG"],
    "trig_cnt_drop": ["CNT_TRIG_DROP"], "dump_cnt_dump": ["CNT_DUMP"], "wr_cnt_err": ["CNT_WR_ERR"],
    "rd_cnt_rd_err": ["CNT_RD_ERR"], "dump_cnt_cut": ["CNT_CUT"],
}
STATE_COUNTERS = ["CNT_VALID", "CNT_EXPIRED", "CNT_MISSING", "CNT_UNWRITTEN", "CNT_READ_ERROR"]
IRQ_OF = {"dump_cnt_dump": 0, "in_cnt_room": 1, "trig_cnt_drop": 1, "wr_cnt_err": 2, "rd_cnt_rd_err": 2}
BUSY = ("in_busy", "wr_busy", "trig_busy", "rd_busy", "dump_busy", "rd_waiting")

DRAINED_ONLY = ("EPOCH", "F", "DATA_BASE_LO", "DATA_BASE_HI", "TAG_BASE_LO", "TAG_BASE_HI")
IDLE_ONLY = ("RATIO", "OFFSET_LO", "OFFSET_HI", "PRE", "POST", "WAIT_LIMIT", "DELAY_INDEX", "DELAY_DATA")
READ_ONLY = ("ID", "SIZE0", "SIZE1", "STATUS") + tuple(COUNTERS)
UNMAPPED = (0x00C, 0x058, 0x05C, 0x0FC, 0x144, 0x148, 0x200, 0x7FC, 0xFFC)


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


class SpecRegisters:
    """The register file as the interface specification describes it."""

    def __init__(self):
        self.packet_bytes = 4 * BUILD["samples"]
        self.reset()
        self.table = {}

    def reset(self):
        self.values = {"CTRL": 0, "EPOCH": 0, "F": 2, "DATA_BASE_LO": 0, "DATA_BASE_HI": 0,
                       "TAG_BASE_LO": 0, "TAG_BASE_HI": 0, "RATIO": 0x100, "OFFSET_LO": 0,
                       "OFFSET_HI": 0, "PRE": 0, "POST": 0, "WAIT_LIMIT": 0x10000, "DELAY_INDEX": 0,
                       "IRQ_ENABLE": 0, "IRQ_STATUS": 0}
        self.counters = {name: 0 for name in COUNTERS}
        self.busy = {name: 0 for name in BUSY}

    @property
    def enabled(self):
        return self.values["CTRL"] & 1

    @property
    def idle(self):
        return not (self.busy["trig_busy"] or self.busy["rd_busy"] or self.busy["dump_busy"])

    @property
    def drained(self):
        return self.idle and not self.enabled and not self.busy["in_busy"] and not self.busy["wr_busy"]

    def name_of(self, address):
        for name, at in ADDRESS.items():
            if at == address & 0xFFC:
                return name
        return None

    def read(self, address):
        name = self.name_of(address)
        if name is None:
            return 0, "SLVERR"
        if name == "ID":
            return 0x5652 << 16 | BUILD["large"] << 8 | 1, "OKAY"
        if name == "SIZE0":
            return BUILD["samples"] << 24 | BUILD["channels"] << 8 | BUILD["beams"], "OKAY"
        if name == "SIZE1":
            beats = 4 * BUILD["samples"] // 16
            return beats << 24 | BUILD["read_ahead"] << 16 | BUILD["maxp"] << 8 | BUILD["queue"], "OKAY"
        if name == "STATUS":
            status = (int(self.idle) | int(self.drained) << 1
                      | int(self.busy["rd_busy"] or self.busy["dump_busy"]) << 2
                      | self.enabled << 3 | self.busy["rd_waiting"] << 4)
            return status, "OKAY"
        if name in self.counters:
            return self.counters[name], "OKAY"
        if name == "DELAY_DATA":
            if not self.idle:
                return 0, "SLVERR"
            word = self.table[self.values["DELAY_INDEX"]]
            return word | (0xFF000000 if word & 0x800000 else 0), "OKAY"
        return self.values[name], "OKAY"

    def write(self, address, data, strb):
        """Response of a write, and its effect, against the state at the accepting edge."""
        name = self.name_of(address)
        if name is None or name in READ_ONLY:
            return "SLVERR"
        mask = strobe_mask(strb)
        if name == "IRQ_STATUS":
            self.values[name] &= ~(data & mask)
            return "OKAY"
        merged = (self.values.get(name, 0) & ~mask) | (data & mask)
        if name == "CTRL":
            if not strb & 1:
                return "OKAY"
            if data & 1 and not self.enabled and not self.drained:
                return "SLVERR"
            self.values["CTRL"] = data & 1
            if data & 0x10:
                self.counters = {counter: 0 for counter in COUNTERS}
            return "OKAY"
        if name in DRAINED_ONLY and not self.drained:
            return "SLVERR"
        if name in IDLE_ONLY and not self.idle:
            return "SLVERR"
        if name == "F" and not 2 <= merged & 0x1F <= 24:
            return "SLVERR"
        if name == "DELAY_INDEX" and (merged & 0xFFFF) >= BUILD["channels"]:
            return "SLVERR"
        if name == "DELAY_DATA":
            if strb & 0b0111 != 0b0111:
                return "SLVERR"
            index = self.values["DELAY_INDEX"]
            self.table[index] = data & 0xFFFFFF
            self.values["DELAY_INDEX"] = (index + 1) % BUILD["channels"]
            return "OKAY"
        keep = {"EPOCH": 0xFFFF, "F": 0x1F, "DATA_BASE_LO": 0xFFFFFFFF & ~(self.packet_bytes - 1),
                "TAG_BASE_LO": 0xFFFFFFF0, "RATIO": 0xFFFFFF, "DELAY_INDEX": 0xFFFF, "IRQ_ENABLE": 0x7}
        self.values[name] = merged & keep.get(name, 0xFFFFFFFF)
        return "OKAY"

    def event(self, counter, amount=1):
        self.counters[counter] = min(self.counters[counter] + amount, 0xFFFFFFFF)


class DelayTable:
    """The trigger unit's side of the delay table port: one access a clock, read data a clock later."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.words = [rng.getrandbits(24) for _ in range(BUILD["channels"])]
        self.accesses = 0

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            write = int(dut.regs_delay_we.value)
            read = int(dut.regs_delay_re.value)
            address = int(dut.regs_delay_addr.value)
            assert not (write and read), "delay table read and written in one clock"
            await RisingEdge(dut.clk)
            if write:
                self.words[address] = int(dut.regs_delay_wdata.value)
                self.accesses += 1
            elif read:
                dut.trig_delay_rdata.value = self.words[address]
                self.accesses += 1


class VrbRegsBench:
    def __init__(self, dut, seed=1):
        # The build shows in the width of the delay table address
        BUILD.update(BUILDS["large" if len(dut.regs_delay_addr) == 10 else "small"])
        self.dut = dut
        self.rng = random.Random(seed)
        self.spec = SpecRegisters()
        self.table = DelayTable(dut, self.rng)
        self.spec.table = dict(enumerate(self.table.words))
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.starts = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.trig_delay_rdata.value = 0
        dut.in_cnt_framing.value = 0
        dut.dump_cnt_state_valid.value = 0
        dut.dump_cnt_state.value = 0
        for name in tuple(PULSES) + BUSY:
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        cocotb.start_soon(self.table.run())
        cocotb.start_soon(self.watch_start())

    async def watch_start(self):
        dut = self.dut
        enabled = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = int(dut.regs_enable.value)
            start = int(dut.regs_start.value)
            assert start == (now and not enabled), "regs_start is not high in exactly the first enabled clock"
            self.starts += start
            enabled = now

    async def set_busy(self, **flags):
        for name, value in flags.items():
            getattr(self.dut, name).value = int(value)
            self.spec.busy[name] = int(value)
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
        return got

    async def check_read(self, name_or_address):
        address = ADDRESS.get(name_or_address, name_or_address)
        expected = self.spec.read(address)
        got = await self.read(address)
        assert got == expected, (f"read 0x{address:03x}: 0x{got[0]:x} {got[1]}, "
                                 f"expected 0x{expected[0]:x} {expected[1]}")
        return got[0]

    async def pulse(self, name, cycles=1):
        getattr(self.dut, name).value = 1
        await ClockCycles(self.dut.clk, cycles)
        getattr(self.dut, name).value = 0

    def check_outputs(self):
        dut, values = self.dut, self.spec.values
        assert int(dut.regs_enable.value) == values["CTRL"] & 1
        assert int(dut.regs_epoch.value) == values["EPOCH"]
        assert int(dut.regs_f.value) == values["F"]
        assert int(dut.regs_data_base.value) == values["DATA_BASE_HI"] << 32 | values["DATA_BASE_LO"]
        assert int(dut.regs_tag_base.value) == values["TAG_BASE_HI"] << 32 | values["TAG_BASE_LO"]
        assert int(dut.regs_ratio.value) == values["RATIO"]
        assert int(dut.regs_offset.value) == values["OFFSET_HI"] << 32 | values["OFFSET_LO"]
        assert int(dut.regs_pre.value) == values["PRE"]
        assert int(dut.regs_post.value) == values["POST"]
        assert int(dut.regs_wait_limit.value) == values["WAIT_LIMIT"]
        assert int(dut.irq.value) == int(values["IRQ_STATUS"] & values["IRQ_ENABLE"] != 0)


async def read_everything(bench):
    for name in ADDRESS:
        if name != "DELAY_DATA" or bench.spec.idle:
            await bench.check_read(name)
    bench.check_outputs()


@cocotb.test()
async def test_reset_values_and_build_words(dut):
    """The first read right after reset, then every register's reset value and the build words."""
    bench = VrbRegsBench(dut)
    await bench.start()
    await bench.check_read("ID")
    await read_everything(bench)
    assert not dut.irq.value
    for address in UNMAPPED:
        await bench.check_read(address)
        await bench.check_write(address, 0xFFFFFFFF)
    for name in READ_ONLY:
        await bench.check_write(name, 0xFFFFFFFF)
    await read_everything(bench)


@cocotb.test()
async def test_write_rules(dut):
    """Drained-only and idle-only registers, the enable rule, ranges, alignment and partial strobes."""
    bench = VrbRegsBench(dut)
    await bench.start()

    # Drained: everything writable, ranges and alignment apply
    for name in DRAINED_ONLY + IDLE_ONLY[:-2]:
        await bench.check_write(name, 0xFFFFFFFF)
    for value in (0, 1, 2, 24, 25, 31, 0xFFFFFF03, 12):
        await bench.check_write("F", value)
    for value in (BUILD["channels"], BUILD["channels"] - 1, 0x10000, 0xFFFF, 3):
        await bench.check_write("DELAY_INDEX", value)
    await read_everything(bench)

    # Partial strobes merge with the current value
    await bench.check_write("DATA_BASE_LO", 0x12345678, strb=0b0010)
    await bench.check_write("OFFSET_HI", 0xA5A5A5A5, strb=0b1100)
    await bench.check_write("PRE", 0x00000011, strb=0b0001)
    await bench.check_write("F", 0x00000019, strb=0b0001)
    await bench.check_write("F", 0x00000000, strb=0b0010)
    await bench.check_write("CTRL", 0x00000001, strb=0b0010)
    await read_everything(bench)

    # Each busy flag in turn: idle-only registers refuse while not idle, drained-only while not drained
    for flag in ("in_busy", "wr_busy", "trig_busy", "rd_busy", "dump_busy"):
        await bench.set_busy(**{flag: 1})
        for name in DRAINED_ONLY + IDLE_ONLY:
            await bench.check_write(name, bench.rng.getrandbits(32))
        await bench.check_read("STATUS")
        await bench.check_read("DELAY_DATA")
        await bench.check_write("CTRL", 1)
        await bench.set_busy(**{flag: 0})
        await read_everything(bench)

    # Enabled: drained-only registers refuse, idle-only ones accept while idle
    await bench.check_write("CTRL", 1)
    for name in DRAINED_ONLY + ("RATIO", "PRE", "POST"):
        await bench.check_write(name, 0x5A5A5A5A)
    await bench.check_write("CTRL", 1)
    await read_everything(bench)

    # Disabled but not drained: the enable is refused until drained
    await bench.set_busy(wr_busy=1, rd_waiting=1, rd_busy=1)
    await bench.check_write("CTRL", 0)
    await bench.check_write("CTRL", 1)
    await bench.check_read("STATUS")
    await bench.set_busy(rd_busy=0, rd_waiting=0)
    await bench.check_write("CTRL", 1)
    await bench.set_busy(wr_busy=0)
    await bench.check_write("CTRL", 0x11)
    await read_everything(bench)
    assert bench.starts == 2, f"{bench.starts} start pulses for two enables"


@cocotb.test()
async def test_delay_table(dut):
    """Stepped writes and reads of the delay table, wrapping, whole-word strobes and refusal while busy."""
    bench = VrbRegsBench(dut, seed=3)
    await bench.start()
    channels = BUILD["channels"]
    first = channels - 5
    await bench.check_write("DELAY_INDEX", first)
    for step in range(9):
        await bench.check_write("DELAY_DATA", bench.rng.getrandbits(32))
    await bench.check_read("DELAY_INDEX")
    for index in list(range(first, channels)) + [0, 1, 2, 3]:
        await bench.check_write("DELAY_INDEX", index)
        await bench.check_read("DELAY_DATA")
        await bench.check_read("DELAY_DATA")
    for strb in (0b0001, 0b0011, 0b0110, 0b1000, 0b1100):
        await bench.check_write("DELAY_DATA", 0x00FFFFFF, strb=strb)
    await bench.check_write("DELAY_DATA", 0xFF800001, strb=0b0111)
    await bench.check_read("DELAY_INDEX")
    await bench.set_busy(trig_busy=1)
    await bench.check_read("DELAY_DATA")
    await bench.check_write("DELAY_DATA", 1)
    await bench.set_busy(trig_busy=0)
    await bench.check_write("DELAY_INDEX", 4)
    await bench.check_read("DELAY_DATA")

    # A read and a write of the table at the same edge never share a clock of the port
    for _ in range(20):
        index = bench.rng.randrange(channels)
        await bench.check_write("DELAY_INDEX", index)
        value = bench.rng.getrandbits(24)
        read_task = cocotb.start_soon(bench.read(ADDRESS["DELAY_DATA"]))
        write_task = cocotb.start_soon(bench.write(ADDRESS["DELAY_DATA"], value))
        got = await read_task
        assert await write_task == "OKAY"
        # The order is free: the read sees either the old word at the index, or the new index's word
        before = bench.spec.table[index]
        bench.spec.write(ADDRESS["DELAY_DATA"], value, 0xF)
        after = bench.spec.table[(index + 1) % channels]
        options = [word | (0xFF000000 if word & 0x800000 else 0) for word in (before, after)]
        assert got[1] == "OKAY" and got[0] in options, f"table read 0x{got[0]:x} against {options}"
    bench.spec.table = dict(enumerate(bench.table.words))
    await bench.check_read("DELAY_DATA")


@cocotb.test()
async def test_counters_and_interrupts(dut):
    """Every counter event, framing pairs, packet states, the clear, saturation and the interrupt bits."""
    bench = VrbRegsBench(dut, seed=5)
    await bench.start()
    await bench.check_write("IRQ_ENABLE", 0xFF)
    rng = bench.rng
    for _ in range(300):
        await FallingEdge(dut.clk)
        chosen = [name for name in PULSES if rng.random() < 0.3]
        for name in chosen:
            getattr(dut, name).value = 1
            for counter in PULSES[name]:
                bench.spec.event(counter)
            if name in IRQ_OF:
                bench.spec.values["IRQ_STATUS"] |= 1 << IRQ_OF[name]
        framing = rng.choice((0, 0, 1, 2))
        dut.in_cnt_framing.value = framing
        bench.spec.event("CNT_FRAMING", framing)
        state = rng.randrange(8)
        valid = rng.random() < 0.5
        dut.dump_cnt_state_valid.value = int(valid)
        dut.dump_cnt_state.value = state
        if valid and state < len(STATE_COUNTERS):
            bench.spec.event(STATE_COUNTERS[state])
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        for name in PULSES:
            getattr(dut, name).value = 0
        dut.in_cnt_framing.value = 0
        dut.dump_cnt_state_valid.value = 0
    await ClockCycles(dut.clk, 2)
    for name in COUNTERS + ["IRQ_STATUS"]:
        await bench.check_read(name)
    bench.check_outputs()

    # Clearing one interrupt bit at a time, with its event in the same clock for the last
    await bench.check_write("IRQ_STATUS", 0x1)
    await bench.check_write("IRQ_STATUS", 0x0)
    await bench.check_write("IRQ_ENABLE", 0x4)
    bench.check_outputs()
    await bench.check_write("IRQ_STATUS", 0x4)
    bench.check_outputs()
    assert int(dut.irq.value) == 0
    clear_task = cocotb.start_soon(bench.write(ADDRESS["IRQ_STATUS"], 0x2))
    while not (int(dut.s_axil_wvalid.value) and int(dut.s_axil_awvalid.value)):
        await FallingEdge(dut.clk)
    await bench.pulse("trig_cnt_drop")
    assert await clear_task == "OKAY"
    bench.spec.event("CNT_TRIG_DROP")
    await bench.check_read("IRQ_STATUS")
    await bench.check_read("CNT_TRIG_DROP")

    # The clear wins over an event in its own clock
    clear_task = cocotb.start_soon(bench.write(ADDRESS["CTRL"], 0x10))
    while not (int(dut.s_axil_wvalid.value) and int(dut.s_axil_awvalid.value)):
        await FallingEdge(dut.clk)
    await bench.pulse("wr_cnt_pkt")
    assert await clear_task == "OKAY"
    bench.spec.counters = {name: 0 for name in COUNTERS}
    for name in COUNTERS:
        await bench.check_read(name)


@cocotb.test()
async def test_random_accesses(dut):
    """Random reads and writes of every address with random strobes and busy flags."""
    bench = VrbRegsBench(dut, seed=int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    await bench.start()
    rng = bench.rng
    addresses = list(ADDRESS.values()) + list(UNMAPPED)
    for _ in range(400):
        if rng.random() < 0.2:
            await bench.set_busy(**{name: int(rng.random() < 0.25) for name in BUSY})
        address = rng.choice(addresses)
        if rng.random() < 0.5:
            if address != ADDRESS["DELAY_DATA"] or rng.random() < 0.3:
                await bench.check_read(address)
        else:
            first = rng.randrange(4)
            last = rng.randrange(first, 4)
            strb = sum(1 << lane for lane in range(first, last + 1))
            data = rng.getrandbits(32)
            if address == ADDRESS["CTRL"] and rng.random() < 0.7:
                data &= 0x1
            if address == ADDRESS["F"] and rng.random() < 0.7:
                data = rng.randrange(32)
            if address == ADDRESS["DELAY_INDEX"] and rng.random() < 0.7:
                data = rng.randrange(2 * BUILD["channels"])
            await bench.check_write(address, data, strb)
        bench.check_outputs()
    await bench.set_busy(**{name: 0 for name in BUSY})
    await read_everything(bench)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with writes and reads in flight: no handshake in reset, and an access in the first clock after."""
    bench = VrbRegsBench(dut, seed=7)
    await bench.start()
    await bench.check_write("PRE", 0x1234)
    await bench.check_write("IRQ_ENABLE", 0x7)
    await bench.pulse("wr_cnt_err")
    for delay in (0, 1, 2, 3):
        # The bus master flushes these at reset and answers them with no response
        writes = [cocotb.start_soon(bench.axil.write(ADDRESS["POST"], (0x100 + step).to_bytes(4, "little")))
                  for step in range(3)]
        reads = [cocotb.start_soon(bench.axil.read(ADDRESS["STATUS"], 4)) for _ in range(3)]
        await ClockCycles(dut.clk, delay)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        for signal in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                       "irq", "regs_enable"):
            assert int(getattr(dut, signal).value) == 0, f"{signal} high in reset"
        for task in writes + reads:
            task.cancel()
        bench.spec.reset()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await bench.check_read("POST")
        await bench.check_write("PRE", 0x99)
        await read_everything(bench)


@cocotb.test()
async def test_register_header(dut):
    """Every register of the map has the same address in the software header."""
    header = Path(__file__).resolve().parents[3] / "sw" / "mfb_vrb_regs.h"
    defined = {}
    for line in header.read_text().splitlines():
        match = re.match(r"#define MFB_VRB_(\w+)\s+0x([0-9A-Fa-f]+)u\s*$", line)
        if match:
            defined[match.group(1)] = int(match.group(2), 16)
    for name, address in ADDRESS.items():
        assert defined.get(name) == address, f"{name}: header 0x{defined.get(name, -1):x}, map 0x{address:03x}"
    await Timer(1, unit="ns")


class RawWriter:
    """Drives the write address and data by hand, so they can arrive apart. B stays with the bus
    master's response sink, which is paused to hold a response."""

    def __init__(self, dut, master):
        self.dut = dut
        self.responses = master.write_if.b_channel

    async def offer(self, valid, ready, delay):
        # Ready comes from a flop, so its value at the falling edge is the one the next rising edge sees
        await ClockCycles(self.dut.clk, delay)
        await FallingEdge(self.dut.clk)
        valid.value = 1
        while True:
            taken = int(ready.value)
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            if taken:
                break
        valid.value = 0

    async def write(self, address, data, strb, address_delay, data_delay, hold):
        dut = self.dut
        dut.s_axil_awaddr.value = address
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strb
        self.responses.pause = hold > 0
        address_task = cocotb.start_soon(self.offer(dut.s_axil_awvalid, dut.s_axil_awready, address_delay))
        data_task = cocotb.start_soon(self.offer(dut.s_axil_wvalid, dut.s_axil_wready, data_delay))
        await address_task
        await data_task
        while not int(dut.s_axil_bvalid.value):
            await FallingEdge(dut.clk)
        response = int(dut.s_axil_bresp.value)
        for _ in range(hold):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            assert int(dut.s_axil_bvalid.value) and int(dut.s_axil_bresp.value) == response, "B changed while held"
            assert not int(dut.s_axil_awready.value) and not int(dut.s_axil_wready.value), \
                "a write channel was ready while B waited"
        self.responses.pause = False
        while int(dut.s_axil_bvalid.value):
            await FallingEdge(dut.clk)
        while not self.responses.empty():
            self.responses.recv_nowait()
        return "OKAY" if response == 0 else "SLVERR"


@cocotb.test()
async def test_write_channels_apart(dut):
    """Address before data, data before address, and a held write response, with reads in between."""
    bench = VrbRegsBench(dut, seed=9)
    await bench.start()
    raw = RawWriter(dut, bench.axil)
    rng = bench.rng
    names = ["PRE", "POST", "RATIO", "EPOCH", "F", "IRQ_ENABLE", "ID", "CTRL"]
    for step in range(40):
        name = rng.choice(names)
        data = rng.getrandbits(32) if name not in ("F", "CTRL") else rng.randrange(32)
        strb = rng.choice((0xF, 0x1, 0x3, 0xC))
        expected = bench.spec.write(ADDRESS[name], data, strb)
        got = await with_timeout(raw.write(ADDRESS[name], data, strb, rng.randrange(4), rng.randrange(4),
                                           rng.randrange(3)), WATCHDOG_NS, "ns")
        assert got == expected, f"write {name} = 0x{data:x} ({strb:04b}): {got}, expected {expected}"
        await bench.check_read(name)
        bench.check_outputs()
