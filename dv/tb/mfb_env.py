"""Top-level testbench environment: clock, reset, bus agents, monitors and watchdog."""

import logging
import random
import warnings

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, First, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiRamWrite, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSource, AxiWriteBus)

from mfb_ctx_mem import ContextMemory
from mfb_handles import reader

# The bus models still pass data through cocotb's deprecated event field
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CLOCK_NS = 2.6
RESET_QUIET_CYCLES = 2
RING_MEMORY_BYTES = 1 << 40

# Ready and valid outputs that must stay low in reset
HANDSHAKE_OUTPUTS = [
    "s_axis_tready",
    "m_axi_ctx_arvalid", "m_axi_ctx_rready", "m_axi_ctx_awvalid", "m_axi_ctx_wvalid", "m_axi_ctx_bready",
    "m_axi_ring_awvalid", "m_axi_ring_wvalid", "m_axi_ring_bready",
    "m_axis_trig_tvalid",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
]

# Every input but the clock and reset, for the random start
DATA_INPUTS = [
    "s_axis_tdata", "s_axis_tuser", "s_axis_tvalid", "s_axis_tlast",
    "m_axi_ctx_arready", "m_axi_ctx_rid", "m_axi_ctx_rdata", "m_axi_ctx_rresp", "m_axi_ctx_rlast",
    "m_axi_ctx_rvalid", "m_axi_ctx_awready", "m_axi_ctx_wready", "m_axi_ctx_bid", "m_axi_ctx_bresp",
    "m_axi_ctx_bvalid",
    "m_axi_ring_awready", "m_axi_ring_wready", "m_axi_ring_bid", "m_axi_ring_bresp", "m_axi_ring_bvalid",
    "m_axis_trig_tready",
    "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
    "s_axil_bready", "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready",
]


class TestFailure(Exception):
    pass


class Ticker:
    """Steps every monitor and driver of the testbench from one coroutine, which is far cheaper than one each."""

    def __init__(self, clock, reset_n):
        self.clock = clock
        self.reset_n = reset_n
        self.cycle = 0
        self.steps = []
        self._reset_n = reader(reset_n)
        cocotb.start_soon(self._run())

    def add(self, step):
        self.steps.append(step)

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            in_reset = not self._reset_n()
            for step in self.steps:
                step(self.cycle, in_reset)


class PauseDriver:
    """Random pauses for several cocotbext-axi channels."""

    def __init__(self, ticker, rng):
        self.rng = rng
        self.channels = []
        ticker.add(self.step)

    def add(self, channel, probability):
        self.channels.append([channel, probability])

    def set_probability(self, channel, probability):
        for entry in self.channels:
            if entry[0] is channel:
                entry[1] = probability

    def step(self, cycle, in_reset):
        for channel, probability in self.channels:
            channel.pause = probability > 0 and self.rng.random() < probability


class TriggerSink:
    def __init__(self, dut, ticker, rng, ready_probability=0.7):
        self.dut = dut
        self.rng = rng
        self.ready_probability = ready_probability
        self.beats = []
        self.triggers = []
        self.errors = []
        self.cycle = 0
        self._pending = None
        self._ready = 0
        self._tvalid = reader(dut.m_axis_trig_tvalid)
        self._tdata = reader(dut.m_axis_trig_tdata)
        self._tlast = reader(dut.m_axis_trig_tlast)
        dut.m_axis_trig_tready.value = 0
        ticker.add(self.step)

    def step(self, cycle, in_reset):
        dut = self.dut
        self.cycle = cycle
        if in_reset:
            self._pending = None
            if self._ready:
                dut.m_axis_trig_tready.value = 0
                self._ready = 0
            return
        if self._ready and self._tvalid():
            data = self._tdata()
            last = self._tlast()
            self.beats.append((cycle, data, last))
            if self._pending is None:
                if last:
                    self.errors.append(f"cycle {cycle}: trigger beat 0 carries tlast")
                self._pending = data
            else:
                if not last:
                    self.errors.append(f"cycle {cycle}: trigger beat 1 lacks tlast")
                self.triggers.append((self._pending, data, cycle))
                self._pending = None
        ready = int(self.ready_probability > 0 and self.rng.random() < self.ready_probability)
        if ready != self._ready:
            dut.m_axis_trig_tready.value = ready
            self._ready = ready


class StreamMonitor:
    """Counts the input beats the block accepts and stamps each with its cycle."""

    def __init__(self, dut, ticker):
        self.valid = reader(dut.s_axis_tvalid)
        self.ready = reader(dut.s_axis_tready)
        self.accepted = []
        ticker.add(self.step)

    def step(self, cycle, in_reset):
        if not in_reset and self.valid() and self.ready():
            self.accepted.append(cycle)


class RingMemory(AxiRamWrite):
    """Ring memory that answers chosen record writes with an error response.

    write_faults maps the ordinal of a record write (0 for the first the memory took) to a response and whether
    its data lands. unwritten holds the record addresses whose latest write was lost.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.write_faults = {}
        self.unwritten = set()
        self.bursts_seen = 0
        self._fault = None
        send = self.b_channel.send

        async def send_response(response):
            if self._fault is not None:
                response.bresp = self._fault
                self._fault = None
            self.bursts_seen += 1
            await send(response)

        self.b_channel.send = send_response

    async def _write(self, address, data):
        record = address - address % 32
        fault = self.write_faults.get(self.bursts_seen)
        if fault is None:
            self.unwritten.discard(record)
            await super()._write(address, data)
            return
        resp, lands = fault
        self._fault = resp
        if lands:
            self.unwritten.discard(record)
            await super()._write(address, data)
        else:
            self.unwritten.add(record)


class RingMonitor:
    """Checks the ring writes and counts the records whose write response has come back."""

    def __init__(self, dut, ticker, errors):
        self.dut = dut
        self.errors = errors
        self.base = 0
        self.size = 0
        self.cycle = 0
        self.bursts = []
        self.addresses = []
        self.responses = 0
        self.landed_records = 0
        self.error_responses = []
        self.port = {name: reader(getattr(dut, f"m_axi_ring_{name}"))
                     for name in ("awvalid", "awready", "awaddr", "awlen", "awsize", "awburst", "awid",
                                  "wvalid", "wready", "wstrb", "bvalid", "bready", "bresp")}
        ticker.add(self.step)

    def _check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def step(self, cycle, in_reset):
        port = self.port
        self.cycle = cycle
        if in_reset:
            self.bursts = []
            self.addresses = []
            self.responses = 0
            return
        if port["awvalid"]() and port["awready"]():
            address = port["awaddr"]()
            length = port["awlen"]() + 1
            self._check(port["awsize"]() == 4, "ring write size is not 16-byte beats")
            self._check(port["awburst"]() == 1, "ring write burst is not INCR")
            self._check(port["awid"]() == 0, "ring write id is not 0")
            self._check(length % 2 == 0, f"ring burst of {length} beats splits a record")
            end = self.base + 32 * self.size
            self._check(self.base <= address and address + 16 * length <= end,
                        f"ring burst at {address:#x} of {length} beats leaves the ring {self.base:#x}-{end:#x}")
            self._check(address >> 12 == (address + 16 * length - 1) >> 12,
                        f"ring burst at {address:#x} crosses 4 KB")
            self.bursts.append(length // 2)
            self.addresses.append(address)
        if port["wvalid"]() and port["wready"]():
            self._check(port["wstrb"]() == 0xFFFF, "ring write strobes not all set")
        if port["bvalid"]() and port["bready"]():
            if self.responses < len(self.bursts):
                self.landed_records += self.bursts[self.responses]
                resp = port["bresp"]()
                if resp:
                    self.error_responses.append((cycle, self.addresses[self.responses], resp))
            else:
                self._check(False, "ring write response with no burst outstanding")
            self.responses += 1


class MfbEnv:
    def __init__(self, dut, seed=1, ctx_latency=20, stream_pause=0.2, memory_ready=0.8,
                 trigger_ready=0.7, axil_pause=0.2, watchdog_cycles=30000):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.ctx_latency = ctx_latency
        self.stream_pause = stream_pause
        self.memory_ready = memory_ready
        self.trigger_ready = trigger_ready
        self.axil_pause = axil_pause
        self.watchdog_cycles = watchdog_cycles
        self.cycle = 0
        self.reset_rise_cycle = None
        self.errors = []
        self.started = False
        self.beats_sent = 0
        self.stalled = Event()

    # clock, random start and first reset
    async def start(self, reset_cycles=10):
        dut = self.dut

        self._raise_reset_sync()

        # A falling reset before the first clock edge, so that no flop is sampled with its random start value
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        # The simulator's own clock saves two Python wake-ups a cycle
        Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()
        self.ticker = Ticker(dut.clk, dut.rst_n)
        self.ticker.add(self._count_cycle)

        # Random inputs only inside reset, where no port may take them as a transfer
        self.randomize_inputs()
        for _ in range(reset_cycles // 2):
            await RisingEdge(dut.clk)
            self.randomize_inputs()

        self._build_agents()
        self._quiet_ports = [getattr(dut, name) for name in HANDSHAKE_OUTPUTS]
        self.ticker.add(self._check_reset_quiet)
        for _ in range(reset_cycles - reset_cycles // 2):
            await RisingEdge(dut.clk)
        await self.release_reset()
        self._watch_last = None
        self._watch_quiet = 0
        self.ticker.add(self._watchdog)
        self.started = True

    def _raise_reset_sync(self):
        """Set the reset synchronizer high, so that the first falling reset reaches the bank's flops.

        A synchronizer that the random start leaves low never falls in simulation, and the bank's flops would keep
        their random values up to the first clock edge, where a real flop is held clear. A netlist has no sync_q
        and starts unknown, and the step from unknown to low is a falling edge there."""
        bank = self.dut.u_bank if hasattr(self.dut, "u_bank") else self.dut
        if not hasattr(bank, "u_rst_sync"):
            raise TestFailure(f"no reset synchronizer u_rst_sync under {bank._name}")
        if hasattr(bank.u_rst_sync, "sync_q"):
            bank.u_rst_sync.sync_q.value = 0b11

    def randomize_inputs(self):
        for name in DATA_INPUTS:
            port = getattr(self.dut, name)
            port.value = self.rng.getrandbits(len(port))

    def _build_agents(self):
        dut = self.dut
        clk = dut.clk
        rst = dut.rst_n

        # Quieten the per-transaction logging of the bus models
        # The stream source also dumps a whole frame cut by a reset, which is expected here
        for name in ("m_axi_ring", "s_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        logging.getLogger(f"cocotb.{dut._name}.s_axis").setLevel(logging.ERROR)

        self.pauses = PauseDriver(self.ticker, random.Random(self.seed + 1))
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), clk, rst,
                                      reset_active_level=False)
        self.pauses.add(self.source, self.stream_pause)
        self.stream_monitor = StreamMonitor(dut, self.ticker)

        self.ctx_mem = ContextMemory(dut, self.ticker, read_latency=self.ctx_latency,
                                     write_latency=self.ctx_latency, seed=self.seed + 2,
                                     ready_probability=self.memory_ready,
                                     data_probability=min(1.0, self.memory_ready + 0.1))

        self.ring_mem = RingMemory(AxiWriteBus.from_prefix(dut, "m_axi_ring"), clk, rst,
                                    reset_active_level=False, size=RING_MEMORY_BYTES)
        for channel in (self.ring_mem.aw_channel, self.ring_mem.w_channel, self.ring_mem.b_channel):
            self.pauses.add(channel, 1.0 - self.memory_ready)

        self.ring_monitor = RingMonitor(dut, self.ticker, self.errors)
        self.trig_sink = TriggerSink(dut, self.ticker, random.Random(self.seed + 4), self.trigger_ready)

        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), clk, rst, reset_active_level=False)
        for channel in (self.axil.write_if.aw_channel, self.axil.write_if.w_channel,
                        self.axil.write_if.b_channel, self.axil.read_if.ar_channel,
                        self.axil.read_if.r_channel):
            self.pauses.add(channel, self.axil_pause)
        for name in ("m_axi_ring_bid", "m_axi_ring_bresp"):
            getattr(dut, name).value = 0

    async def release_reset(self):
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_n.value = 1
        self.reset_rise_cycle = self.cycle

    async def reset(self, cycles=8, at_edge_offset=None):
        """Reset in the middle of whatever is going on, memories included."""
        dut = self.dut
        offset = round(self.rng.uniform(0.1, 0.9) * CLOCK_NS if at_edge_offset is None else at_edge_offset, 3)
        await Timer(offset, unit="ns")
        dut.rst_n.value = 0
        self.source.clear()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await self.release_reset()
        self.beats_sent = len(self.stream_monitor.accepted)

    def _count_cycle(self, cycle, in_reset):
        self.cycle = cycle

    def in_reset_window(self):
        if not int(self.dut.rst_n.value):
            return True
        return self.reset_rise_cycle is not None and self.cycle - self.reset_rise_cycle <= RESET_QUIET_CYCLES

    def _check_reset_quiet(self, cycle, in_reset):
        # The ticker read the reset at this edge, so the window is in_reset_window() without a second read
        if not in_reset and not (self.reset_rise_cycle is not None
                                 and self.cycle - self.reset_rise_cycle <= RESET_QUIET_CYCLES):
            return
        for name, port in zip(HANDSHAKE_OUTPUTS, self._quiet_ports):
            # Any bit other than 0 is a one or unknown
            if port._handle.get_signal_val_binstr().strip("0"):
                self.error(f"{name} is {port.value} in reset or at the two edges after it")

    def progress_signature(self):
        return (len(self.stream_monitor.accepted), len(self.ctx_mem.read_bursts), len(self.ctx_mem.write_bursts),
                len(self.trig_sink.beats), self.ctx_mem.outstanding_reads, self.ctx_mem.outstanding_writes,
                self.axil.write_if.in_flight_operations, self.axil.read_if.in_flight_operations,
                self.ring_monitor.responses)

    def work_pending(self):
        return ((not self.source.idle()) or self.ctx_mem.outstanding_reads or self.ctx_mem.outstanding_writes
                or not self.axil.write_if.idle() or not self.axil.read_if.idle())

    def _watchdog(self, cycle, in_reset):
        signature = self.progress_signature()
        if signature != self._watch_last or in_reset or not self.work_pending():
            self._watch_last = signature
            self._watch_quiet = 0
            return
        self._watch_quiet += 1
        if self._watch_quiet == self.watchdog_cycles:
            self.error(f"watchdog: no progress for {self.watchdog_cycles} cycles with traffic pending")
            self.stalled.set()
            # Raising here ends the test even when it waits on a bus transfer that will never finish
            raise TestFailure(f"watchdog: no progress for {self.watchdog_cycles} cycles at cycle {cycle}")

    def error(self, message):
        if len(self.errors) < 200:
            self.log.error(message)
        self.errors.append(message)

    # stream input
    def send_beats(self, beats):
        """Queue beats (tdata, tuser, tlast). Beats between two tlast marks go out as one frame."""
        frame_data = bytearray()
        frame_user = []
        for tdata, tuser, tlast in beats:
            frame_data += tdata.to_bytes(8, "little")
            frame_user += [tuser] * 8
            self.beats_sent += 1
            if tlast:
                self.source.send_nowait(AxiStreamFrame(bytes(frame_data), tuser=frame_user))
                frame_data = bytearray()
                frame_user = []
        if frame_data:
            raise ValueError("beats must end with tlast, so merge a block without one into the next block")

    async def wait_cycles(self, cycles):
        if cycles <= 0:
            return
        await First(ClockCycles(self.dut.clk, cycles), self.stalled.wait())
        self._raise_if_stalled()

    def _raise_if_stalled(self):
        if self.stalled.is_set():
            raise TestFailure(f"watchdog: no progress for {self.watchdog_cycles} cycles at cycle {self.cycle}")

    async def wait_until(self, predicate, limit, what):
        edge = RisingEdge(self.dut.clk)
        for _ in range(limit):
            if predicate():
                return
            await edge
            self._raise_if_stalled()
        if predicate():
            return
        raise TestFailure(f"timed out after {limit} cycles waiting for {what}")

    async def wait_stream_drained(self, limit=200000):
        await self.wait_until(lambda: self.source.idle() and len(self.stream_monitor.accepted) >= self.beats_sent,
                              limit, "the input stream to drain")

    def collect_errors(self):
        return self.errors + self.ctx_mem.errors + self.trig_sink.errors
