"""Corner turn environment: a row source, an AXI write memory with latency and errors, and a reference of the rings."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

MASK64 = (1 << 64) - 1

# Build sizes from the interface specification (FDMT front end, sizes and memory layout)
BUILDS = {
    "small": dict(beams=2, rows_cap=32, ring=1024),
    "large": dict(beams=8, rows_cap=1104, ring=4096),
}

RESP_OKAY = 0
RESP_SLVERR = 2


def row_value(beam, row, index):
    """A value that names its beam, row and spectrum, so a stale or foreign slot shows."""
    mixed = (index * 0x9E37 + row * 0x1F1 + beam * 0x3C7 + (index >> 7) * 0x51) ^ (index >> 3)
    return mixed & 0xFFFF


@dataclass
class Spectrum:
    beam: int
    index: int
    restart: bool = False
    rows: int = 0


@dataclass
class Beam:
    """Reference state of one beam: its run, newest index and the latest index at every ring position."""
    live: bool = False
    newest: int = -1
    run_start: int = 0
    written: int = -1
    marks_expected: list = field(default_factory=list)
    position: dict = field(default_factory=dict)


class TurnBench:
    def __init__(self, dut, seed=1, rows=24):
        self.dut = dut
        self.random = random.Random(seed)
        self.build_name = "large" if len(dut.tree_spec_beam) == 3 else "small"
        build = BUILDS[self.build_name]
        self.beams = build["beams"]
        self.rows_cap = build["rows_cap"]
        self.ring = build["ring"]
        self.rows = rows
        self.base = 0x0000_0012_3400_0000
        self.enable = 1

        # row source
        self.spectra = []
        self.sent_newest = {}
        self.current = None
        self.row = 0
        self.row_gap = 0.0
        self.rows_accepted = 0
        self.offered_cycles = 0

        # memory
        self.memory = {}
        self.error_addresses = set()
        self.latency = 100
        self.aw_ready = 1.0
        self.w_ready = 1.0
        self.b_gap = 0.0
        self.aw_queue = []
        self.w_queue = []
        self.pending = []
        self.b_current = None
        self.writes = 0
        self.error_responses = 0

        # reference and observations
        self.state = [Beam() for _ in range(self.beams)]
        self.cycle = 0
        self.errors = []
        self.events = []
        self.werr_pulses = 0
        self.in_reset = False
        self.released = 0

    # address arithmetic of the store
    def ring_address(self, beam, row, index):
        return (self.base + (beam * self.rows_cap + row) * 2 * self.ring + (index % self.ring) * 2) & MASK64

    def decode(self, address):
        offset = address - self.base
        ring_bytes = 2 * self.ring
        row_global, within = divmod(offset, ring_bytes)
        beam, row = divmod(row_global, self.rows_cap)
        return beam, row, within // 2

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])

    # traffic
    def send(self, beam, index, restart=False, rows=None):
        """Queue a spectrum; a gap restarts its beam, as the input unit flags it."""
        previous = self.sent_newest.get(beam)
        restart = restart or previous is None or index != previous + 1
        self.sent_newest[beam] = index
        self.spectra.append(Spectrum(beam, index, restart, self.rows if rows is None else rows))

    def send_indices(self, beams, indices):
        for index in indices:
            for beam in beams:
                self.send(beam, index)

    def idle(self):
        return self.current is None and not self.spectra

    def _drive_idle(self):
        dut = self.dut
        dut.tree_row_valid.value = 0
        dut.tree_row_value.value = 0
        dut.tree_row_first.value = 0
        dut.tree_row_last.value = 0
        dut.tree_spec_beam.value = 0
        dut.tree_spec_index.value = 0
        dut.tree_spec_restart.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_bresp.value = 0
        dut.m_axi_bid.value = 0

    def _drive_regs(self):
        dut = self.dut
        dut.regs_enable.value = self.enable
        dut.regs_base.value = self.base
        upstream_idle = int(self.idle())
        dut.in_idle.value = upstream_idle
        dut.tree_idle.value = upstream_idle

    async def start(self, reset_cycles=5):
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        self._drive_regs()
        self._drive_idle()
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.released = self.cycle
        cocotb.start_soon(self._run())

    async def reset(self, cycles=4):
        """Reset in mid-traffic. The memory and the reference forget everything with the block."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            await ReadOnly()
            self._check_closed("during reset")
            await FallingEdge(dut.clk)
        self._drive_idle()
        self.spectra = []
        self.sent_newest = {}
        self.current = None
        self.aw_queue = []
        self.w_queue = []
        self.pending = []
        self.b_current = None
        self.state = [Beam() for _ in range(self.beams)]
        dut.rst_n.value = 1
        self.in_reset = False
        self.released = self.cycle

    def _check_closed(self, when):
        for name in ("tree_row_ready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready"):
            self.check(int(getattr(self.dut, name).value) == 0, f"{name} high {when}")

    async def wait_idle(self, limit=200000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (self.idle() and not self.aw_queue and not self.w_queue and not self.pending
                    and self.b_current is None and int(self.dut.turn_idle.value) == 1):
                return
        self.check(False, "the turn unit never became idle")

    async def wait_drained(self, limit=200000):
        """Every spectrum sent and every write answered, with the tiles left open."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (self.idle() and not self.aw_queue and not self.w_queue and not self.pending
                    and self.b_current is None and int(self.dut.m_axi_awvalid.value) == 0):
                for _ in range(20):
                    await RisingEdge(self.dut.clk)
                return
        self.check(False, "traffic never drained")

    # one pass a clock: drive for the next rising edge, then watch what it takes
    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            self._drive_regs()
            self._drive_rows()
            self._drive_memory()
            await ReadOnly()
            if self.cycle - self.released <= 1:
                self._check_closed("in the two clocks after reset")
            self._watch()

    def _drive_rows(self):
        dut = self.dut
        if self.current is None and self.spectra:
            self.current = self.spectra.pop(0)
            self.row = 0
        spectrum = self.current
        offer = spectrum is not None and self.random.random() >= self.row_gap
        dut.tree_row_valid.value = int(offer)
        self.offering = offer
        if spectrum is not None:
            dut.tree_row_value.value = row_value(spectrum.beam, self.row, spectrum.index)
            dut.tree_row_first.value = int(self.row == 0)
            dut.tree_row_last.value = int(self.row == spectrum.rows - 1)
            dut.tree_spec_beam.value = spectrum.beam if self.row == 0 else 0
            dut.tree_spec_index.value = spectrum.index if self.row == 0 else 0
            dut.tree_spec_restart.value = int(spectrum.restart) if self.row == 0 else 0

    def _drive_memory(self):
        dut = self.dut
        dut.m_axi_awready.value = int(self.random.random() < self.aw_ready)
        dut.m_axi_wready.value = int(self.random.random() < self.w_ready)
        if self.b_current is None and self.pending and self.pending[0][0] <= self.cycle \
                and self.random.random() >= self.b_gap:
            self.b_current = self.pending.pop(0)
        if self.b_current is not None:
            _, address, _, _ = self.b_current
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bresp.value = RESP_SLVERR if address in self.error_addresses else RESP_OKAY
        else:
            dut.m_axi_bvalid.value = 0

    def _watch(self):
        dut = self.dut
        spectrum = self.current
        if self.offering:
            self.offered_cycles += 1
        if self.offering and int(dut.tree_row_ready.value):
            self._take_row(spectrum)
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            self.check(int(dut.m_axi_awlen.value) == 0, "a write burst longer than one beat")
            self.check(int(dut.m_axi_awsize.value) == 4 and int(dut.m_axi_awburst.value) == 1,
                       "write size or burst type")
            self.check(int(dut.m_axi_awid.value) == 0, "write ID not zero")
            address = int(dut.m_axi_awaddr.value)
            self.check(address % 16 == 0, f"write address {address:#x} not beat aligned")
            self.aw_queue.append(address)
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            self.check(int(dut.m_axi_wlast.value) == 1, "WLAST low on a single-beat write")
            self.w_queue.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value)))
        while self.aw_queue and self.w_queue:
            address = self.aw_queue.pop(0)
            data, strobe = self.w_queue.pop(0)
            self._check_beat(address, data, strobe)
            self.pending.append((self.cycle + self.latency, address, data, strobe))
        if self.b_current is not None and int(dut.m_axi_bready.value):
            _, address, data, strobe = self.b_current
            if address in self.error_addresses:
                self.error_responses += 1
            else:
                for slot in range(8):
                    if (strobe >> (2 * slot)) & 3:
                        self.memory[address + 2 * slot] = (data >> (16 * slot)) & 0xFFFF
            self.writes += 1
            self.b_current = None
        if int(dut.turn_cnt_werr.value):
            self.werr_pulses += 1
        if int(dut.turn_lost_valid.value):
            self.events.append(("lost", int(dut.turn_lost_beam.value), int(dut.turn_lost_first.value),
                                int(dut.turn_lost_last.value)))
        if int(dut.turn_wt_valid.value):
            beam = int(dut.turn_wt_beam.value)
            index = int(dut.turn_wt_index.value)
            self.events.append(("wt", beam, index))
            self._check_written(beam, index)
        if int(dut.turn_restart_valid.value):
            beam = int(dut.turn_restart_beam.value)
            self.events.append(("restart", beam, int(dut.turn_restart_index.value),
                                int(dut.turn_restart_lower.value)))
            self._check_mark(beam, int(dut.turn_restart_index.value), int(dut.turn_restart_lower.value))

    # reference
    def _take_row(self, spectrum):
        if self.row == 0:
            state = self.state[spectrum.beam]
            if spectrum.restart:
                state.marks_expected.append((spectrum.index, state.live and spectrum.index <= state.newest,
                                             state.newest))
                state.run_start = spectrum.index
            state.live = True
            state.newest = spectrum.index
        state = self.state[spectrum.beam]
        if self.row < self.rows_cap:
            state.position[(self.row, spectrum.index % self.ring)] = spectrum.index
        self.rows_accepted += 1
        self.row += 1
        if self.row == spectrum.rows:
            self.current = None

    def _check_beat(self, address, data, strobe):
        beam, row, position = self.decode(address)
        self.check(beam < self.beams and row < self.rows_cap, f"write outside the store at {address:#x}")
        if beam >= self.beams:
            return
        state = self.state[beam]
        for slot in range(8):
            if (strobe >> (2 * slot)) & 3 == 0:
                continue
            self.check((strobe >> (2 * slot)) & 3 == 3, f"half a slot strobed at {address:#x}")
            index = state.position.get((row, position + slot))
            if index is None:
                self.check(False, f"beam {beam} row {row} slot {slot} written but never received")
                continue
            value = (data >> (16 * slot)) & 0xFFFF
            self.check(value == row_value(beam, row, index),
                       f"beam {beam} row {row} index {index}: wrote {value:#06x}, "
                       f"expected {row_value(beam, row, index):#06x}")

    def _check_written(self, beam, index):
        state = self.state[beam]
        if state.marks_expected:
            # still the run before a restart whose marker has not come
            state.written = index
            return
        self.check(index <= state.newest, f"beam {beam} written through {index} beyond newest {state.newest}")
        self.check(index > state.written, f"beam {beam} written-through index went back from {state.written} "
                   f"to {index}")
        state.written = index
        # every row of every index of the run up to it, newer than a ring back, is in memory
        low = max(state.run_start, index - self.ring + 1)
        rows = min(self.rows, self.rows_cap)
        for sample in range(low, index + 1):
            for row in range(rows):
                if state.position.get((row, sample % self.ring)) != sample:
                    continue
                address = self.ring_address(beam, row, sample)
                if address in self.error_addresses or (address & ~15) in self.error_addresses:
                    continue
                seen = self.memory.get(address)
                if seen != row_value(beam, row, sample):
                    self.check(False, f"beam {beam} written through {index} but row {row} of {sample} "
                               f"is {seen} in memory")
                    return

    def _check_mark(self, beam, index, lower):
        state = self.state[beam]
        if not state.marks_expected:
            self.check(False, f"restart of beam {beam} at {index} that was not sent")
            return
        expected, expected_lower, previous = state.marks_expected.pop(0)
        self.check(index == expected, f"beam {beam} restart marker at {index}, expected {expected}")
        self.check(previous < 0 or state.written == previous,
                   f"beam {beam} restart at {index} before the old run was written through "
                   f"({state.written}, newest {previous})")
        self.check(bool(lower) == bool(expected_lower), f"beam {beam} restart at {index}: lower flag {lower}")
        state.written = -1
