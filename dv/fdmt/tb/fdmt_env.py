"""Clock, reset, drivers, memory, monitors and the test flow of the FDMT front end's testbench."""

import logging
import random
import sys
import warnings
from collections import deque
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import RisingEdge, Timer  # noqa: E402
from cocotbext.axi import AxiLiteBus, AxiLiteMaster  # noqa: E402

from mfb_env import Ticker  # noqa: E402
from mfb_handles import known_bits, reader  # noqa: E402
from mfb_fdmt_model import (ADDRESS, COUNTERS, CUT_DISABLE, CUT_OVERTAKE, CUT_READ_ERROR, OKAY, ROWS_CAP,  # noqa: E402
                            FdmtBuild, FdmtModel, OutputHeader, active_word, make_plan, spectrum_beats,
                            unpack_samples)

# The bus models still pass data through cocotb's deprecated event field
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CLOCK_NS = 2.6
RESET_QUIET_CYCLES = 2
RESET_SETTLE = 8
MASK128 = (1 << 128) - 1
BASE = 0x0000_0020_4000_0000
BEAT_BYTES = 16
RESP_SLVERR = 2

HANDSHAKE_OUTPUTS = [
    "s_axis_spec_tready", "m_axis_tvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
]
DATA_INPUTS = [
    "s_axis_spec_tdata", "s_axis_spec_tuser", "s_axis_spec_tvalid", "s_axis_spec_tlast", "m_axis_tready",
    "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_arready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
    "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
    "s_axil_bready", "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready",
]


class TestFailure(Exception):
    pass


def unknown_fill(address):
    """Contents of a memory word that was never written, fixed by its address."""
    value = (address * 0x9E3779B97F4A7C15 + 0x632BE59BD9B4E019) & ((1 << 64) - 1)
    return (value << 64 | value ^ 0xA5A5A5A5A5A5A5A5) & MASK128


class Ports:
    """The front end's ports on the design under test, whose names carry a prefix in a wrapper."""

    def __init__(self, dut, prefix=""):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        handle = getattr(self._dut, self._prefix + name)
        setattr(self, name, handle)
        return handle


class SpectrumSource:
    """Input beats at one a clock, None in the queue being an idle clock. Every beat offered outside reset must be
    taken at once, so a beat not taken is an error."""

    def __init__(self, env):
        dut = env.dut
        self.env = env
        self.data = dut.s_axis_spec_tdata
        self.user = dut.s_axis_spec_tuser
        self.last = dut.s_axis_spec_tlast
        self.valid = dut.s_axis_spec_tvalid
        self.ready = reader(dut.s_axis_spec_tready)
        self.queue = deque()
        self.offered = None
        self.accepted = []  # (cycle, tdata, tuser, tlast)
        self.not_ready = 0
        self.valid.value = 0

    def idle(self):
        return not self.queue and self.offered is None

    def step(self, cycle, in_reset):
        if in_reset:
            self.offered = None
            self.valid.value = 0
            return
        if self.offered is not None:
            if self.ready():
                self.accepted.append((cycle,) + self.offered)
            else:
                self.not_ready += 1
                if self.not_ready <= 5:
                    self.env.error(f"clock {cycle}: s_axis_spec_tready low with a beat offered")
        self.offered = None
        if self.queue:
            beat = self.queue.popleft()
            if beat is not None:
                self.offered = beat
                self.data.value = beat[0]
                self.user.value = beat[1]
                self.last.value = beat[2]
        self.valid.value = int(self.offered is not None)


class BlockSink:
    """Takes the output stream with ready at a given probability or held low, decodes its blocks and checks their
    framing."""

    def __init__(self, env, ready=1.0, watch_only=False):
        self.env = env
        self.watch_only = watch_only
        self.listeners = []
        dut = env.dut
        self.tdata = dut.m_axis_tdata
        self.tdata_bits = dut.m_axis_tdata._handle.get_signal_val_binstr
        self.tuser = reader(dut.m_axis_tuser)
        self.tlast = reader(dut.m_axis_tlast)
        self.tvalid = reader(dut.m_axis_tvalid)
        self.tready = dut.m_axis_tready
        self.tready_now = reader(dut.m_axis_tready)
        self.rng = random.Random(env.rng.random())
        self.ready = ready
        self.hold = False
        # Hold once this many beats have been taken
        self.hold_at = None
        self.driven = 0
        self.beats = 0
        self.blocks = []  # (first cycle, header, samples)
        self.ends = []  # clock of each block's last beat
        self.current = None
        if not watch_only:
            self.tready.value = 0

    def step(self, cycle, in_reset):
        if self.watch_only:
            if not in_reset and self.tvalid() and self.tready_now():
                self.beats += 1
                self.take(cycle, self.port_value(cycle), self.tuser(), self.tlast())
            return
        if in_reset:
            self.current = None
            self.driven = 0
            self.tready.value = 0
            return
        if self.driven and self.tvalid():
            self.beats += 1
            self.take(cycle, self.port_value(cycle), self.tuser(), self.tlast())
        if self.hold_at is not None and self.beats >= self.hold_at:
            self.hold = True
        ready = 0 if self.hold else int(self.ready >= 1.0 or self.rng.random() < self.ready)
        if ready != self.driven:
            self.tready.value = ready
            self.driven = ready

    def port_value(self, cycle):
        value, whole = known_bits(self.tdata_bits())
        if not whole:
            self.env.error(f"clock {cycle}: output tdata {self.tdata.value} has unknown bits")
        return value

    def take(self, cycle, tdata, tuser, tlast):
        for listener in self.listeners:
            listener(tdata, tuser, tlast)
        env = self.env
        beats = env.build.out_beats
        if tuser & 1:
            if self.current is not None:
                env.error(f"clock {cycle}: header after {len(self.current[2]) // 4} of {beats} data beats")
            header = OutputHeader.decode(tdata, tuser)
            if tuser >> 15 & 1 or tlast:
                env.error(f"clock {cycle}: header beat with tuser[15] or tlast set ({tuser:#x}, {tlast})")
            self.current = (cycle, header, [])
            return
        if self.current is None:
            env.error(f"clock {cycle}: data beat with no header")
            return
        if tuser:
            env.error(f"clock {cycle}: data beat with tuser {tuser:#x}")
        samples = self.current[2]
        samples += unpack_samples(tdata)
        done = len(samples) == 4 * beats
        if bool(tlast) != done:
            env.error(f"clock {cycle}: tlast {tlast} on data beat {len(samples) // 4} of {beats}")
        if done:
            self.blocks.append(self.current)
            self.ends.append(cycle)
            self.current = None


class Memory:
    """AXI4 memory on the master: one beat a clock on W and R, responses in order after a latency, error responses
    on chosen beats, and checks of every burst against the specification, of reads against writes without their
    response, and of the ring bounds."""

    def __init__(self, env, write_latency=100, read_latency=100):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(env.rng.random())
        self.write_latency = write_latency
        self.read_latency = read_latency
        self.aw_ready = 1.0
        self.w_ready = 1.0
        self.ar_ready = 1.0
        # While held, no new write response is offered
        self.hold_b = False
        # A fetch that the ring guard later finds overtaken may read a beat whose newer write is still out, so a test
        # that overtakes the ring turns this check off and leaves it to the output comparison
        self.check_reads = True
        self.write_error = None  # (ordinal, address, strobe) -> resp
        self.read_error = None  # (ordinal, address, beats) -> resp
        self.words = {}
        self.ring_bytes = None
        self.store_bytes = None
        self.write_beats = 0
        self.read_beats = 0
        self.writes = []  # (cycle, address, strobe, resp)
        self.reads = []  # (cycle, address, beats, resp)
        self.port = {name: reader(getattr(self.dut, f"m_axi_{name}"))
                     for name in ("awvalid", "awaddr", "awlen", "awsize", "awburst", "awid", "wvalid", "wstrb", "wlast",
                                  "bready", "arvalid", "araddr", "arlen", "arsize", "arburst", "arid", "rready")}
        self.wdata_bits = self.dut.m_axi_wdata._handle.get_signal_val_binstr
        self._clear()
        for name in ("m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_arready", "m_axi_rvalid",
                     "m_axi_bresp", "m_axi_rresp", "m_axi_rlast", "m_axi_bid", "m_axi_rid"):
            getattr(self.dut, name).value = 0

    def _clear(self):
        self.aw_queue = deque()
        self.w_queue = deque()
        self.b_queue = deque()
        self.r_queue = deque()
        self.unanswered = {}
        self.driven = {"aw": 0, "w": 0, "b": 0, "ar": 0, "r": 0}
        self.write_ordinal = 0
        self.read_ordinal = 0
        self.last_b_time = 0
        self.last_r_time = 0

    def outstanding(self):
        return len(self.aw_queue) + len(self.w_queue) + len(self.b_queue) + len(self.r_queue)

    def read_word(self, address):
        return self.words.get(address, unknown_fill(address))

    def check(self, condition, message):
        if not condition:
            self.env.error(f"clock {self.env.cycle}: {message}")

    def check_burst(self, kind, address, length, size, burst, ident):
        self.check(size == 4, f"{kind} size {size}, expected 16-byte beats")
        self.check(burst == 1, f"{kind} burst type {burst}, expected INCR")
        self.check(ident == 0, f"{kind} id {ident}, expected 0")
        self.check(address % BEAT_BYTES == 0, f"{kind} address {address:#x} not beat aligned")
        end = address + (length + 1) * BEAT_BYTES - 1
        self.check(address >> 12 == end >> 12, f"{kind} burst at {address:#x} crosses 4 KB")
        if self.ring_bytes is not None:
            self.check(address // self.ring_bytes == end // self.ring_bytes,
                       f"{kind} burst at {address:#x} crosses a ring end")
        if self.store_bytes is not None:
            self.check(BASE <= address and end < BASE + self.store_bytes,
                       f"{kind} burst at {address:#x} outside the row store")

    def step(self, cycle, in_reset):
        dut = self.dut
        if in_reset:
            self._clear()
            for name in ("m_axi_bvalid", "m_axi_rvalid", "m_axi_awready", "m_axi_wready", "m_axi_arready"):
                getattr(dut, name).value = 0
            return
        driven = self.driven
        port = self.port

        # handshakes at this edge
        if driven["aw"] and port["awvalid"]():
            address = port["awaddr"]()
            length = port["awlen"]()
            self.check_burst("write", address, length, port["awsize"](), port["awburst"](), port["awid"]())
            self.check(length == 0, f"write burst of {length + 1} beats, expected single beats")
            self.aw_queue.append(address)
            self.unanswered[address] = self.unanswered.get(address, 0) + 1
        if driven["w"] and port["wvalid"]():
            # Rows made from RAM contents of before a beam's first spectrum can be unknown in simulation, and no
            # sent sample may use them, so unknown bits are stored as zeros and left to the output comparison
            data, _ = known_bits(self.wdata_bits())
            self.w_queue.append((data, port["wstrb"](), port["wlast"]()))
            self.write_beats += 1
        took_b = driven["b"] and port["bready"]()
        if took_b:
            _, _, address = self.b_queue.popleft()
            self.unanswered[address] -= 1
        if driven["ar"] and port["arvalid"]():
            address = port["araddr"]()
            length = port["arlen"]()
            self.check_burst("read", address, length, port["arsize"](), port["arburst"](), port["arid"]())
            for beat in range(length + 1 if self.check_reads else 0):
                self.check(not self.unanswered.get(address + BEAT_BYTES * beat),
                           f"read of {address + BEAT_BYTES * beat:#x} before the response of its write")
            resp = self.read_error(self.read_ordinal, address, length + 1) if self.read_error else 0
            self.read_ordinal += 1
            self.reads.append((cycle, address, length + 1, resp))
            time = max(cycle + self.read_latency, self.last_r_time + 1)
            self.last_r_time = time + length
            self.r_queue.append([time, address, resp, length + 1])
        if driven["r"] and port["rready"]():
            burst = self.r_queue[0]
            self.read_beats += 1
            burst[3] -= 1
            burst[1] += BEAT_BYTES
            if burst[3] == 0:
                self.r_queue.popleft()
        self.complete_writes(cycle)

        # next values
        self.drive("aw", dut.m_axi_awready, self.aw_ready)
        self.drive("w", dut.m_axi_wready, self.w_ready)
        self.drive("ar", dut.m_axi_arready, self.ar_ready)
        # A hold never takes back a response already offered
        b_valid = int(bool(self.b_queue) and self.b_queue[0][0] <= cycle
                      and (not self.hold_b or (driven["b"] and not took_b)))
        if b_valid:
            dut.m_axi_bresp.value = self.b_queue[0][1]
        if b_valid != driven["b"]:
            dut.m_axi_bvalid.value = b_valid
            driven["b"] = b_valid
        r_valid = int(bool(self.r_queue) and self.r_queue[0][0] <= cycle)
        if r_valid:
            _, address, resp, left = self.r_queue[0]
            dut.m_axi_rdata.value = self.read_word(address)
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = int(left == 1)
        if r_valid != driven["r"]:
            dut.m_axi_rvalid.value = r_valid
            driven["r"] = r_valid

    def drive(self, channel, port, probability):
        value = int(probability >= 1.0 or (probability > 0 and self.rng.random() < probability))
        if value != self.driven[channel]:
            port.value = value
            self.driven[channel] = value

    def complete_writes(self, cycle):
        while self.aw_queue and self.w_queue:
            address = self.aw_queue.popleft()
            data, strobe, last = self.w_queue.popleft()
            self.check(last == 1, f"write beat at {address:#x} without wlast")
            resp = self.write_error(self.write_ordinal, address, strobe) if self.write_error else 0
            self.write_ordinal += 1
            self.writes.append((cycle, address, strobe, resp))
            old = self.read_word(address)
            mask = 0
            for lane in range(16):
                if strobe >> lane & 1:
                    mask |= 0xFF << (8 * lane)
            self.words[address] = (old & ~mask) | (data & mask)
            time = max(cycle + self.write_latency, self.last_b_time + 1)
            self.last_b_time = time
            self.b_queue.append((time, resp or 0, address))


class QuietCheck:
    """Every ready and valid output is low in reset and at the first two edges after it, and the spectrum input is
    ready at every clock after that."""

    def __init__(self, env, first_edge=0):
        self.env = env
        self.first_edge = first_edge
        self.ports = [(name, getattr(env.dut, name)) for name in HANDSHAKE_OUTPUTS]
        self.input_ready = env.dut.s_axis_spec_tready
        self.input_ready_bits = env.dut.s_axis_spec_tready._handle.get_signal_val_binstr
        # Attached to a block already out of reset, there is nothing to check until the next reset
        self.release = None if not int(env.top.rst_n.value) else -RESET_QUIET_CYCLES

    def step(self, cycle, in_reset):
        if cycle < self.first_edge:
            return
        if in_reset:
            self.release = None
        elif self.release is None:
            self.release = cycle
        if not in_reset and cycle - self.release >= RESET_QUIET_CYCLES:
            if self.input_ready_bits() != "1":
                self.env.error(f"clock {cycle}: s_axis_spec_tready is {self.input_ready.value} at edge "
                               f"{cycle - self.release + 1} after reset")
            return
        for name, port in self.ports:
            if port._handle.get_signal_val_binstr().strip("0"):
                self.env.error(f"clock {cycle}: {name} is {port.value} in reset or at the two edges after it")


class FdmtBench:
    """One test's block, model and figures. Spectra go to the input queue and to the model in the same order, and
    the output is compared with the model's block sets at the end."""

    def __init__(self, dut, seed=1, write_latency=100, read_latency=100, sink_ready=1.0, max_cycles=2_000_000,
                 quiet_cycles=50_000, prefix="", watch_output=False):
        self.top = dut
        self.dut = Ports(dut, prefix)
        self.prefix = prefix
        self.watch_output = watch_output
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.errors = []
        self.misses = []
        self.figures = []
        self.write_latency = write_latency
        self.read_latency = read_latency
        self.sink_ready = sink_ready
        self.max_cycles = max_cycles
        self.quiet_cycles = quiet_cycles
        self.build = None
        self.model = None
        self.plan = None
        self.sent_spectra = {}
        self.ended_by_header = set()
        self.beats_queued = 0

    @property
    def cycle(self):
        return self.ticker.cycle

    def error(self, message):
        if len(self.errors) < 200:
            self.log.error(message)
        self.errors.append(message)

    def figure(self, text):
        self.log.info(text)
        self.figures.append(text)

    def miss(self, text):
        self.log.warning("miss: %s", text)
        self.misses.append(text)

    # bring-up
    async def start(self, reset_cycles=10, ticker=None):
        """Reset and bring up the block, or with a ticker, join a clock and reset that another bench drives."""
        top = self.top
        if ticker is None:
            top.rst_n.value = 0
            await Timer(1, unit="ns")
            top.rst_n.value = 1
            await Timer(1, unit="ns")
            self.raise_reset_sync()
            top.rst_n.value = 0
            await Timer(1, unit="ns")
            # The simulator's own clock saves two Python wake-ups a cycle
            Clock(top.clk, CLOCK_NS, unit="ns", impl="gpi").start()
            self.ticker = Ticker(top.clk, top.rst_n)
            self.ticker.add(QuietCheck(self, first_edge=2).step)
            for _ in range(reset_cycles // 2):
                for name in DATA_INPUTS:
                    port = getattr(self.dut, name)
                    port.value = self.rng.getrandbits(len(port))
                await RisingEdge(top.clk)
        else:
            self.ticker = ticker
            self.ticker.add(QuietCheck(self).step)

        self.source = SpectrumSource(self)
        self.sink = BlockSink(self, self.sink_ready, self.watch_output)
        self.memory = Memory(self, self.write_latency, self.read_latency)
        logging.getLogger(f"cocotb.{top._name}.{self.prefix}s_axil").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(top, self.prefix + "s_axil"), top.clk, top.rst_n,
                                  reset_active_level=False)
        for step in (self.source.step, self.sink.step, self.memory.step, self.watchdog):
            self.ticker.add(step)
        self.last_progress = (0, None)
        if ticker is None:
            for _ in range(reset_cycles - reset_cycles // 2):
                await RisingEdge(top.clk)
            await Timer(CLOCK_NS / 4, unit="ns")
            top.rst_n.value = 1
        await self.cycles(RESET_SETTLE)

        ident = await self.read("ID")
        self.build = FdmtBuild.large() if ident >> 8 & 0xFF else FdmtBuild.small()
        self.memory.ring_bytes = 2 * self.build.ring
        self.model = FdmtModel(self.build)
        for name in ("ID", "SIZE0", "SIZE1", "SIZE2"):
            value = await self.read(name)
            if value != self.model.read(ADDRESS[name]):
                self.error(f"{name} reads {value:#x}, the {self.build.name} build gives "
                           f"{self.model.read(ADDRESS[name]):#x}")
        return self.build

    def raise_reset_sync(self):
        """Set the reset synchronizer high, so that the falling reset reaches the units as an edge.

        The bound checkers arm at the first falling edge of their unit's reset. A synchronizer that the random start
        leaves low never falls, and every checker would stay off for the whole run. A netlist has no sync_q and
        starts unknown, and the step from unknown to low is a falling edge there."""
        sync = getattr(self.top, "u_rst_sync", None)
        if sync is not None and hasattr(sync, "sync_q"):
            sync.sync_q.value = (1 << len(sync.sync_q)) - 1

    async def cycles(self, count):
        edge = RisingEdge(self.top.clk)
        for _ in range(count):
            await edge
        self.check_failed()

    def check_failed(self):
        if len(self.errors) >= 200:
            raise TestFailure(self.errors[0])

    async def wait_until(self, predicate, limit, what):
        edge = RisingEdge(self.top.clk)
        for _ in range(limit):
            if predicate():
                return
            await edge
        if not predicate():
            raise TestFailure(f"clock {self.cycle}: {what} did not happen within {limit} clocks")

    def watchdog(self, cycle, in_reset):
        if cycle >= self.max_cycles:
            self.error(f"watchdog: the test ran past {self.max_cycles} clocks")
            raise TestFailure(self.errors[-1])
        signature = (len(self.source.accepted), self.sink.beats, self.memory.write_beats, self.memory.read_beats)
        if signature != self.last_progress[1]:
            self.last_progress = (cycle, signature)

    # registers
    async def write(self, name, value, strobe=0xF, expect=OKAY, model=True):
        address = ADDRESS[name] if isinstance(name, str) else name
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        lanes = [lane for lane in range(4) if strobe >> lane & 1]
        response = await self.axil.write(address + lanes[0], data[lanes[0]:lanes[-1] + 1])
        resp = int(response.resp)
        expected = self.model.write(address, value, strobe) if model else expect
        if expect is not None and expected != expect:
            self.error(f"model answers {expected} to {name} = {value:#x}, the test expects {expect}")
        if resp != expected:
            self.error(f"clock {self.cycle}: write {name} = {value:#x} answered {resp}, expected {expected}")
        return resp

    async def read(self, name, expect=OKAY):
        address = ADDRESS[name] if isinstance(name, str) else name
        response = await self.axil.read(address, 4)
        resp = int(response.resp)
        if expect is not None and resp != expect:
            self.error(f"clock {self.cycle}: read {name} answered {resp}, expected {expect}")
        return int.from_bytes(response.data, "little")

    async def configure(self, top=None, beams=None, trials=None, offset=0, shift=0, fill=0, irq_enable=0x3F,
                        plan=None, enable=True):
        build = self.build
        self.band_top = build.f_min if top is None else top
        self.beams = build.beams if beams is None else beams
        self.trials = build.trials if trials is None else trials
        self.plan = plan or make_plan(build.channels, self.trials, build.levels, build.block, self.band_top)
        await self.write("ACTIVE", active_word(self.beams, self.trials))
        await self.write("OUT_OFFSET", offset)
        await self.write("OUT_SHIFT", shift)
        await self.write("FILL", fill)
        await self.write("BASE_LO", BASE & 0xFFFFFFFF)
        await self.write("BASE_HI", BASE >> 32)
        for address, data in self.model.load_plan(self.plan):
            await self.write(address, data)
        await self.write("IRQ_ENABLE", irq_enable)
        self.memory.store_bytes = self.beams * ROWS_CAP[build.name][build.levels] * 2 * build.ring
        if enable:
            await self.write("CTRL", 1)

    async def control(self, value, expect=OKAY):
        """A CTRL write once every queued beat has gone in and been counted, so that the model sees it at the same
        point of the input."""
        await self.wait_until(self.source.idle, 10_000_000, "the input queue emptying")
        await self.cycles(16)
        return await self.write("CTRL", value, expect=expect)

    # input
    def send(self, beam, index, values, restart=False, overflow=False, data_beats=None):
        """Queue a spectrum. With overflow the test has arranged that the input FIFO has no room for it. With
        data_beats the spectrum stops after that many data beats without tlast, so the next header ends it short."""
        beats = spectrum_beats(beam, index, values, restart)
        if data_beats is not None and data_beats < len(beats) - 1:
            beats = beats[:1 + data_beats]
            self.ended_by_header.add((beam, index))
        self.source.queue.extend(beats)
        if overflow:
            self.model.overflow(beam, index)
            beats_to_model = beats[1:]
        else:
            beats_to_model = beats
        for beat in beats_to_model:
            self.model.beat(*beat)
        self.beats_queued += len(beats)
        self.sent_spectra[(beam, index)] = self.beats_queued

    def idle_clocks(self, count):
        self.source.queue.extend([None] * count)

    def interval(self):
        """Clocks between the first headers of consecutive index sets that the specification says are absorbed."""
        return self.beams * (self.plan.totals[0] + 64)

    def send_indices(self, first, count, data, beams=None, interval=None, restart_at=()):
        """Every active beam's spectrum of each index, back to back, with the sets an interval apart. data(beam,
        index) gives the channel values."""
        beams = range(self.beams) if beams is None else beams
        interval = self.interval() if interval is None else interval
        for index in range(first, first + count):
            for beam in beams:
                self.send(beam, index, data(beam, index), (beam, index) in restart_at)
            self.idle_clocks(max(0, interval - len(beams) * (self.build.data_beats + 1)))

    # end of a test
    async def drain(self, limit=2_000_000):
        """Wait for the input to go in, every ready set to come out and the memory to fall quiet."""
        await self.wait_until(self.source.idle, limit, "the input queue emptying")
        quiet = 0
        edge = RisingEdge(self.top.clk)
        last = None
        for _ in range(limit):
            await edge
            signature = (self.sink.beats, self.memory.write_beats, self.memory.read_beats)
            quiet = quiet + 1 if signature == last and self.memory.outstanding() == 0 else 0
            last = signature
            if quiet >= self.quiet_cycles // 10:
                return
        raise TestFailure(f"clock {self.cycle}: the output did not fall quiet")

    async def disable_and_idle(self, limit=200_000):
        await self.control(0)
        for _ in range(limit // 64):
            status = await self.read("STATUS")
            if status & 1:
                self.model.idle_reached()
                return
            await self.cycles(64)
        raise TestFailure(f"clock {self.cycle}: STATUS.idle did not rise after the disable")

    def observed_sets(self):
        """Blocks grouped into sets: consecutive blocks of one beam and index with trials 0, 1, 2 and so on."""
        sets = []
        for (cycle, header, samples), end in zip(self.sink.blocks, self.sink.ends):
            current = sets[-1] if sets else None
            if current and current["beam"] == header.beam and current["index"] == header.index \
                    and header.trial == len(current["blocks"]):
                current["blocks"].append((cycle, header, samples))
                current["end"] = end
                continue
            if header.trial != 0:
                self.error(f"clock {cycle}: block set of beam {header.beam} at {header.index} starts at trial "
                           f"{header.trial}")
            sets.append({"beam": header.beam, "index": header.index, "blocks": [(cycle, header, samples)],
                         "end": end})
        return sets

    def begun_sets(self, beam):
        """The beam's block sets whose first header has been offered, the one in progress included."""
        count = sum(1 for item in self.observed_sets() if item["beam"] == beam)
        current = self.sink.current
        if current is not None:
            header = current[1]
        elif int(self.dut.m_axis_tvalid.value) and int(self.dut.m_axis_tuser.value) & 1:
            header = OutputHeader.decode(int(self.dut.m_axis_tdata.value), int(self.dut.m_axis_tuser.value))
        else:
            return count
        if header.beam == beam and header.trial == 0:
            count += 1
        return count

    def compare(self, cuts=(), unsent=()):
        """Every sent block against the model, sample for sample. A set sent short or not at all is allowed only
        for a cause in cuts (CUT_OVERTAKE, CUT_READ_ERROR, CUT_DISABLE); unsent names the causes under which a set
        may be missing entirely."""
        build = self.build
        model = self.model
        observed = self.observed_sets()
        expected = {}
        for item in model.sets:
            expected.setdefault((item.beam, item.block), []).append(item)
        order = {beam: [] for beam in range(build.beams)}
        for item in observed:
            beam, index = item["beam"], item["index"]
            if index % build.block:
                self.error(f"block set of beam {beam} at index {index}, not a multiple of T")
                continue
            key = (beam, index // build.block)
            if not expected.get(key):
                self.error(f"block set {key[1]} of beam {beam} sent and not expected, or sent twice")
                continue
            model_set = expected[key].pop(0)
            order[beam].append(next(number for number, other in enumerate(model.sets) if other is model_set))
            for cycle, header, samples in item["blocks"]:
                if header.first != model_set.first:
                    self.error(f"clock {cycle}: block {key[1]} of beam {beam} trial {header.trial} first-block flag "
                               f"{header.first}, model {model_set.first}")
                want = [int(value) for value in model_set.samples[header.trial]]
                if samples != want:
                    wrong = [i for i in range(len(want)) if samples[i] != want[i]]
                    self.error(f"clock {cycle}: block {key[1]} of beam {beam} trial {header.trial}: {len(wrong)} "
                               f"samples differ, first at {wrong[0]} ({samples[wrong[0]]} against {want[wrong[0]]})")
            sent = len(item["blocks"])
            if sent < model_set.samples.shape[0]:
                if len(cuts) != 1:
                    self.error(f"block set {key[1]} of beam {beam} ends after {sent} of "
                               f"{model_set.samples.shape[0]} trials")
                else:
                    model.cut(beam, key[1], sent, cuts[0], model_set)
        for key, left in sorted(expected.items(), key=lambda pair: (pair[0][1], pair[0][0])):
            for model_set in left:
                if len(unsent) == 1:
                    model.cut(key[0], key[1], 0, unsent[0], model_set)
                else:
                    self.error(f"block set {key[1]} of beam {key[0]} was not sent")
        for beam, blocks in order.items():
            if blocks != sorted(blocks):
                self.error(f"block sets of beam {beam} out of the model's order: {blocks}")

    async def check_counters(self, skip=()):
        for name in COUNTERS:
            if name in skip:
                continue
            value = await self.read(name)
            if value != self.model.counters[name]:
                self.error(f"{name} reads {value}, the model gives {self.model.counters[name]}")
        status = await self.read("STATUS")
        expected = self.model.status_word()
        if status != expected:
            self.error(f"STATUS reads {status:#x}, the model gives {expected:#x}")
        irq_status = await self.read("IRQ_STATUS")
        if irq_status != self.model.registers["IRQ_STATUS"]:
            self.error(f"IRQ_STATUS reads {irq_status:#x}, the model gives {self.model.registers['IRQ_STATUS']:#x}")
        if int(self.dut.irq.value) != int(self.model.irq()):
            self.error(f"irq is {int(self.dut.irq.value)}, the model gives {int(self.model.irq())}")

    def report(self, name):
        """Print the figures and the misses, then fail on any error."""
        lines = [f"{name}, {self.build.name} build:"] + [f"  {text}" for text in self.figures]
        lines += [f"  miss: {text}" for text in self.misses] or ["  misses: none"]
        print("\n".join(lines))
        if self.errors:
            raise TestFailure(f"{len(self.errors)} errors, first: {self.errors[0]}")
        if self.misses:
            raise TestFailure(f"{len(self.misses)} misses, first: {self.misses[0]}")

    # figures
    def completion_clock(self, beam, index):
        """The clock at which a queued spectrum is complete: its last data beat, or the header that ends it short.
        None while that beat has not gone in, or when no header follows a spectrum cut short."""
        accepted = self.source.accepted
        position = self.sent_spectra.get((beam, index))
        if position is None:
            return None
        if (beam, index) in self.ended_by_header:
            if position >= len(accepted) or not accepted[position][2] & 1:
                return None
            return accepted[position][0]
        if position > len(accepted):
            return None
        return accepted[position - 1][0]

    def set_latencies(self):
        """Each sent set with its closing spectrum's completion clock, the clocks from there to its first header,
        and the clocks spent after that point sending the sets ahead of it."""
        build = self.build
        observed = self.observed_sets()
        entries = []
        for number, item in enumerate(observed):
            complete = self.completion_clock(item["beam"], self.model.closing(item["index"] // build.block))
            if complete is None:
                continue
            ahead = [other for other in observed[:number] if other["end"] > complete]
            entries.append({"item": item, "complete": complete, "latency": item["blocks"][0][0] - complete,
                            "sets_ahead": len(ahead),
                            "ahead": sum(other["end"] - max(other["blocks"][0][0], complete) for other in ahead)})
        return entries

    def latency_figures(self):
        """Clocks from the completion of each sent set's closing spectrum to its first header."""
        return [entry["latency"] for entry in self.set_latencies()]

    def latency_bound(self):
        build = self.build
        return (2 * (build.beams + 1) * (self.plan.totals[0] + 64) + build.subbands * build.cache_beats
                + 8 * max(self.write_latency, self.read_latency) + 4096)


__all__ = ["FdmtBench", "TestFailure", "CUT_DISABLE", "CUT_OVERTAKE", "CUT_READ_ERROR", "RESP_SLVERR", "BASE"]
