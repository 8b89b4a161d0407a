"""Clock, reset, drivers, memory and monitors of the ring-buffer controller's testbench."""

import logging
import random
import warnings
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

# The bank's testbench is on the path once vrb_model is imported
from vrb_model import Trace

from mfb_env import Ticker
from mfb_handles import reader

# The bus models still pass data through cocotb's deprecated event field
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

CLOCK_NS = 2.6
RESET_QUIET_CYCLES = 2
MASK128 = (1 << 128) - 1

# Ready outputs of the ports that never wait, high from the fifth edge after reset on
NEVER_WAIT = ["s_axis_volt_tready", "m_axi_bready", "m_axi_rready"]
NEVER_WAIT_EDGE = 5
HANDSHAKE_OUTPUTS = [
    "s_axis_volt_tready", "s_axis_trig_tready", "m_axis_dump_tvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
]
DATA_INPUTS = [
    "s_axis_volt_tdata", "s_axis_volt_tuser", "s_axis_volt_tvalid",
    "s_axis_trig_tdata", "s_axis_trig_tlast", "s_axis_trig_tvalid",
    "m_axis_dump_tready",
    "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_arready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
    "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid", "s_axil_bready",
    "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready",
]


class TestFailure(Exception):
    pass


class Ports:
    """The controller's ports on the design under test, whose names may carry a prefix in a wrapper."""

    def __init__(self, dut, prefix=""):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        handle = getattr(self._dut, self._prefix + name)
        setattr(self, name, handle)
        return handle

    def has(self, name):
        return hasattr(self._dut, self._prefix + name)


def unknown_fill(address):
    """Contents of a memory word that was never written, fixed by its address."""
    value = (address * 0x9E3779B97F4A7C15 + 0x632BE59BD9B4E019) & ((1 << 64) - 1)
    return (value << 64 | value ^ 0xA5A5A5A5A5A5A5A5) & MASK128


class StreamSource:
    """Beats (tdata and a second field) at full rate or with random gaps. None in the queue is an idle clock.
    not_ready counts the clocks on which a beat was offered and not taken."""

    def __init__(self, dut, stream, field, record, rng, gap=0.0):
        self.data = getattr(dut, f"{stream}_tdata")
        self.field = getattr(dut, f"{stream}_{field}")
        self.valid = getattr(dut, f"{stream}_tvalid")
        self.ready = reader(getattr(dut, f"{stream}_tready"))
        self.record = record
        self.rng = rng
        self.gap = gap
        self.queue = deque()
        self.offered = None
        self.not_ready = 0
        self.drive_in_reset = False
        self.valid.value = 0

    def idle(self):
        return not self.queue and self.offered is None

    def _offer(self, beat):
        self.offered = beat
        self.data.value = beat[0]
        self.field.value = beat[1]

    def step(self, cycle, in_reset):
        if in_reset:
            # A beat offered through reset must not be taken until the block is out of it
            if self.drive_in_reset and (self.queue or self.offered is not None):
                if self.offered is None:
                    self._offer(self.queue.popleft())
                self.valid.value = 1
                return
            self.offered = None
            self.valid.value = 0
            return
        if self.offered is not None:
            if self.ready():
                self.record.append((cycle, self.offered[0], self.offered[1]))
                self.offered = None
            else:
                self.not_ready += 1
        while self.offered is None and self.queue and not (self.gap and self.rng.random() < self.gap):
            beat = self.queue.popleft()
            if beat is None:
                break
            self._offer(beat)
        self.valid.value = int(self.offered is not None)


class TrigMonitor:
    """Records the trigger beats that another block sends the controller."""

    def __init__(self, dut, trace):
        self.dut = dut
        self.trace = trace
        self.queue = ()
        self.not_ready = 0
        self.port = {name: reader(getattr(dut, f"s_axis_trig_{name}"))
                     for name in ("tvalid", "tready", "tdata", "tlast")}

    def idle(self):
        return True

    def step(self, cycle, in_reset):
        port = self.port
        if in_reset or not port["tvalid"]():
            return
        if port["tready"]():
            self.trace.trig.append((cycle, port["tdata"](), port["tlast"]()))
        else:
            self.not_ready += 1


class DumpSink:
    def __init__(self, dut, trace, rng, ready=1.0):
        self.dut = dut
        self.trace = trace
        self.rng = rng
        self.ready = ready
        self.driven = 0
        self.trailers = 0
        self.drive_in_reset = False
        # ready stays low once this many beats have been taken, until it is set back to None
        self.hold_from = None
        self.port = {name: reader(getattr(dut, f"m_axis_dump_{name}"))
                     for name in ("tvalid", "tuser", "tlast", "tdata")}
        dut.m_axis_dump_tready.value = 0

    def step(self, cycle, in_reset):
        dut = self.dut
        if in_reset:
            self.driven = int(self.drive_in_reset)
            dut.m_axis_dump_tready.value = self.driven
            return
        port = self.port
        if self.driven and port["tvalid"]():
            user = port["tuser"]()
            last = port["tlast"]()
            self.trace.dump.append((cycle, port["tdata"](), user, last))
            if last:
                self.trailers += 1
        ready = int(self.ready >= 1.0 or (self.ready > 0 and self.rng.random() < self.ready))
        if self.hold_from is not None and len(self.trace.dump) >= self.hold_from:
            ready = 0
        if ready != self.driven:
            dut.m_axis_dump_tready.value = ready
            self.driven = ready


class Memory:
    """AXI4 memory on the controller's master: one beat a clock on W and R, responses after a fixed latency and
    in order, and error responses on chosen bursts. A write burst with an error response is not stored."""

    def __init__(self, dut, trace, rng, write_latency=100, read_latency=100):
        self.dut = dut
        self.trace = trace
        self.rng = rng
        self.write_latency = write_latency
        self.read_latency = read_latency
        self.aw_ready = 1.0
        self.w_ready = 1.0
        self.ar_ready = 1.0
        self.w_stalled = False
        self.write_error = None  # (ordinal, address, beats) -> resp
        self.after_response = None  # (address, beats) of each write response, before the next clock is driven
        self.read_error = None
        self.drive_in_reset = False
        self.words = {}
        self.has_id = dut.has("m_axi_bid")
        self.port = {name: reader(getattr(dut, f"m_axi_{name}"))
                     for name in ("awvalid", "awaddr", "awlen", "awsize", "awburst", "wvalid", "wdata", "wstrb",
                                  "wlast", "bready", "arvalid", "araddr", "arlen", "arsize", "arburst", "rready")
                     + (("awid", "arid") if self.has_id else ())}
        self._clear()
        for name in ("m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_arready", "m_axi_rvalid",
                     "m_axi_bresp", "m_axi_rresp", "m_axi_rlast"):
            getattr(dut, name).value = 0
        if self.has_id:
            dut.m_axi_bid.value = 0
            dut.m_axi_rid.value = 0

    def _clear(self):
        self.aw_queue = deque()
        self.w_beats = []
        self.b_queue = deque()
        self.r_queue = deque()
        self.driven = {"aw": 0, "w": 0, "b": 0, "ar": 0, "r": 0}
        self.write_ordinal = 0
        self.read_ordinal = 0
        self.last_b_time = 0
        self.last_r_time = 0
        self.reads_in_flight = 0
        self.r_beats = 0

    def read_word(self, address):
        return self.words.get(address, unknown_fill(address))

    def outstanding(self):
        return len(self.aw_queue) + len(self.b_queue) + len(self.r_queue)

    def step(self, cycle, in_reset):
        dut = self.dut
        if in_reset:
            self._clear()
            for name in ("m_axi_bvalid", "m_axi_rvalid"):
                getattr(dut, name).value = 0
            for channel, name in (("aw", "m_axi_awready"), ("w", "m_axi_wready"), ("ar", "m_axi_arready")):
                self.driven[channel] = int(self.drive_in_reset)
                getattr(dut, name).value = self.driven[channel]
            return
        driven = self.driven
        port = self.port

        # handshakes at this edge
        if driven["aw"] and port["awvalid"]():
            record = (cycle, port["awaddr"](), port["awlen"](), port["awsize"](), port["awburst"](),
                      port["awid"]() if self.has_id else 0)
            self.trace.aw.append(record)
            self.aw_queue.append(record)
        if driven["w"] and port["wvalid"]():
            record = (cycle, port["wdata"](), port["wstrb"](), port["wlast"]())
            self.trace.w.append(record)
            self.w_beats.append(record)
        if driven["b"] and port["bready"]():
            self.trace.b.append((cycle, self.b_queue[0][1]))
            _, _, address, beats = self.b_queue.popleft()
            if self.after_response is not None:
                self.after_response(address, beats)
        if driven["ar"] and port["arvalid"]():
            self._accept_read(cycle, port["araddr"](), port["arlen"]())
            self.trace.ar.append((cycle, port["araddr"](), port["arlen"](), port["arsize"](), port["arburst"](),
                                  port["arid"]() if self.has_id else 0))
        if driven["r"] and port["rready"]():
            burst = self.r_queue[0]
            address, resp, left = burst[1], burst[2], burst[3]
            self.trace.r.append((cycle, self.read_word(address), resp, int(left == 1)))
            self.r_beats += 1
            if left == 1:
                self.r_queue.popleft()
            else:
                self.r_queue[0] = (burst[0], address + 16, resp, left - 1)
        self._complete_writes(cycle)

        # next values
        self._drive("aw", "m_axi_awready", self.aw_ready)
        self._drive("w", "m_axi_wready", 0.0 if self.w_stalled else self.w_ready)
        self._drive("ar", "m_axi_arready", self.ar_ready)
        b_valid = int(bool(self.b_queue) and self.b_queue[0][0] <= cycle)
        if b_valid:
            dut.m_axi_bresp.value = self.b_queue[0][1]
        if b_valid != driven["b"]:
            dut.m_axi_bvalid.value = b_valid
            driven["b"] = b_valid
        r_valid = int(bool(self.r_queue) and self.r_queue[0][0] <= cycle)
        if r_valid:
            time, address, resp, left = self.r_queue[0]
            dut.m_axi_rdata.value = self.read_word(address)
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = int(left == 1)
        if r_valid != driven["r"]:
            dut.m_axi_rvalid.value = r_valid
            driven["r"] = r_valid

    def _drive(self, channel, name, probability):
        value = int(probability >= 1.0 or (probability > 0 and self.rng.random() < probability))
        if value != self.driven[channel]:
            getattr(self.dut, name).value = value
            self.driven[channel] = value

    def _complete_writes(self, cycle):
        # W beats follow the order of the bursts, so a burst is complete once its beat count has arrived
        while self.aw_queue and len(self.w_beats) >= self.aw_queue[0][2] + 1:
            _, address, length = self.aw_queue[0][:3]
            self.aw_queue.popleft()
            beats = self.w_beats[:length + 1]
            del self.w_beats[:length + 1]
            resp = self.write_error(self.write_ordinal, address, length + 1) if self.write_error else 0
            self.write_ordinal += 1
            if not resp:
                for number, (_, data, strb, _) in enumerate(beats):
                    self.words[address + 16 * number] = data
            time = max(cycle + self.write_latency, self.last_b_time + 1)
            self.last_b_time = time
            self.b_queue.append((time, resp or 0, address, length + 1))

    def _accept_read(self, cycle, address, length):
        resp = self.read_error(self.read_ordinal, address, length + 1) if self.read_error else 0
        self.read_ordinal += 1
        time = max(cycle + self.read_latency, self.last_r_time + 1)
        self.last_r_time = time + length
        self.r_queue.append((time, address, resp or 0, length + 1))


class RegisterMonitor:
    """Records every register write with the edge at which it was accepted and the edge at which it took effect."""

    def __init__(self, dut, trace):
        self.dut = dut
        self.trace = trace
        self.port = {name: reader(getattr(dut, f"s_axil_{name}"))
                     for name in ("awvalid", "awready", "awaddr", "wvalid", "wready", "wdata", "wstrb", "bvalid",
                                  "bready", "bresp")}
        self._clear()

    def _clear(self):
        self.addresses = deque()
        self.data = deque()
        self.accepted = deque()
        self.offered = None

    def step(self, cycle, in_reset):
        port = self.port
        if in_reset:
            self._clear()
            return
        if port["awvalid"]() and port["awready"]():
            self.addresses.append((cycle, port["awaddr"]()))
        if port["wvalid"]() and port["wready"]():
            self.data.append((cycle, port["wdata"](), port["wstrb"]()))
        while self.addresses and self.data:
            address_cycle, address = self.addresses.popleft()
            data_cycle, data, strb = self.data.popleft()
            self.accepted.append((max(address_cycle, data_cycle), address, data, strb))
        if port["bvalid"]():
            if self.offered is None:
                # The write took effect at the edge that raised bvalid, one before this one
                self.offered = cycle - 1
            if port["bready"]():
                if not self.accepted:
                    raise TestFailure(f"clock {cycle}: register write response with no write accepted")
                accept, address, data, strb = self.accepted.popleft()
                self.trace.reg_writes.append((accept, self.offered, address, data, strb, port["bresp"]()))
                self.offered = None


class QuietCheck:
    """Every ready and valid output is low in reset and at the first two edges after it, and the ports that never
    wait are ready from the fifth edge on."""

    def __init__(self, env):
        self.env = env
        self.ports = [(name, getattr(env.dut, name)) for name in HANDSHAKE_OUTPUTS]
        self.never_wait = [(name, getattr(env.dut, name)) for name in NEVER_WAIT]
        # Attached to a block already out of reset, there is nothing to check until the next reset
        self.release = None if not int(env.top.rst_n.value) else -RESET_QUIET_CYCLES

    def step(self, cycle, in_reset):
        if in_reset:
            self.release = None
        elif self.release is None:
            self.release = cycle
        if not in_reset and cycle - self.release >= NEVER_WAIT_EDGE - 1:
            for name, port in self.never_wait:
                if port._handle.get_signal_val_binstr() != "1":
                    self.env.error(f"clock {cycle}: {name} is {port.value} at edge {cycle - self.release + 1} "
                                   f"after reset")
            return
        if not in_reset and cycle - self.release >= RESET_QUIET_CYCLES:
            return
        for name, port in self.ports:
            if port._handle.get_signal_val_binstr().strip("0"):
                self.env.error(f"clock {cycle}: {name} is {port.value} in reset or at the two edges after it")


class VrbEnv:
    def __init__(self, dut, seed=1, write_latency=100, read_latency=100, volt_gap=0.0, trig_gap=0.0, dump_ready=1.0,
                 axil_pause=0.0, max_cycles=200000, quiet_cycles=20000, prefix="", trigger_source=True):
        self.top = dut
        self.dut = Ports(dut, prefix)
        self.prefix = prefix
        self.trigger_source = trigger_source
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.trace = Trace()
        self.errors = []
        self.max_cycles = max_cycles
        self.quiet_cycles = quiet_cycles
        self.write_latency = write_latency
        self.read_latency = read_latency
        self.volt_gap = volt_gap
        self.trig_gap = trig_gap
        self.dump_ready = dump_ready
        self.axil_pause = axil_pause
        self.failed = Event()
        self.failure = None

    @property
    def cycle(self):
        return self.ticker.cycle

    async def start(self, reset_cycles=10):
        top = self.top
        # A falling reset before the first clock edge, after the simulator's own start values are in place, so that
        # no flop is sampled with its random start value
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
        self.trace.resets.append(0)
        self.ticker.add(QuietCheck(self).step)
        for _ in range(reset_cycles // 2):
            self.randomize_inputs()
            await RisingEdge(top.clk)
        self.attach(self.ticker)
        for _ in range(reset_cycles - reset_cycles // 2):
            await RisingEdge(top.clk)
        await self.release_reset()

    def raise_reset_sync(self):
        """Set the reset synchronizer high, so that the falling reset reaches the units as an edge.

        The units' bound checkers arm at the first falling edge of their reset, which is the synchronizer's output.
        A synchronizer that the random start leaves low never falls, and those checkers would stay off for the
        whole run. A netlist has no sync_q and starts unknown, and the step from unknown to low is a falling edge
        there."""
        if not hasattr(self.top, "u_rst_sync"):
            raise TestFailure(f"no reset synchronizer u_rst_sync under {self.top._name}")
        sync = self.top.u_rst_sync
        if hasattr(sync, "sync_q"):
            sync.sync_q.value = (1 << len(sync.sync_q)) - 1

    def attach(self, ticker):
        """Build the drivers and monitors on a clock and reset that something else drives."""
        dut = self.dut
        self.ticker = ticker
        if not self.trace.resets:
            self.trace.resets.append(0)
        rng = self.rng
        self.volt = StreamSource(dut, "s_axis_volt", "tuser", self.trace.volt, random.Random(rng.random()),
                                 self.volt_gap)
        if self.trigger_source:
            self.trig = StreamSource(dut, "s_axis_trig", "tlast", self.trace.trig, random.Random(rng.random()),
                                     self.trig_gap)
        else:
            self.trig = TrigMonitor(dut, self.trace)
        self.sink = DumpSink(dut, self.trace, random.Random(rng.random()), self.dump_ready)
        self.memory = Memory(dut, self.trace, random.Random(rng.random()), self.write_latency, self.read_latency)
        self.registers = RegisterMonitor(dut, self.trace)
        logging.getLogger(f"cocotb.{self.top._name}.{self.prefix}s_axil").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.top, self.prefix + "s_axil"), self.top.clk,
                                  self.top.rst_n, reset_active_level=False)
        self.pause_rng = random.Random(rng.random())
        for step in (self.volt.step, self.trig.step, self.sink.step, self.memory.step, self.registers.step,
                     self._axil_pauses, self._watchdog):
            self.ticker.add(step)
        if not any(getattr(step, "__self__", None).__class__ is QuietCheck for step in self.ticker.steps):
            self.ticker.add(QuietCheck(self).step)
        self._last_progress = (0, None)

    def randomize_inputs(self):
        for name in DATA_INPUTS:
            port = getattr(self.dut, name)
            port.value = self.rng.getrandbits(len(port))

    async def release_reset(self):
        await Timer(CLOCK_NS / 4, unit="ns")
        self.top.rst_n.value = 1

    async def reset(self, cycles=8, keep_queues=False):
        """Reset in the middle of traffic, with the memory and every driver reset too."""
        await Timer(round(self.rng.uniform(0.1, 0.9) * CLOCK_NS, 3), unit="ns")
        self.top.rst_n.value = 0
        self.trace.resets.append(self.cycle + 1)
        if not keep_queues:
            self.volt.queue.clear()
            self.trig.queue.clear()
        for _ in range(cycles):
            await RisingEdge(self.top.clk)
        await self.release_reset()

    def _axil_pauses(self, cycle, in_reset):
        if self.axil_pause:
            pause = self.pause_rng.random() < self.axil_pause
            for channel in (self.axil.write_if.aw_channel, self.axil.write_if.w_channel,
                            self.axil.write_if.b_channel, self.axil.read_if.ar_channel,
                            self.axil.read_if.r_channel):
                channel.pause = pause

    def progress(self):
        trace = self.trace
        return (len(trace.volt), len(trace.trig), len(trace.aw), len(trace.w), len(trace.b), len(trace.ar),
                len(trace.r), len(trace.dump), len(trace.reg_writes))

    def _watchdog(self, cycle, in_reset):
        if cycle >= self.max_cycles:
            self._fail(f"watchdog: the test ran past {self.max_cycles} clocks")
        signature = self.progress()
        if signature != self._last_progress[1]:
            self._last_progress = (cycle, signature)
        elif cycle - self._last_progress[0] >= self.quiet_cycles and self.work_pending():
            self._fail(f"watchdog: no port moved for {self.quiet_cycles} clocks with work pending "
                       f"({self.pending_work()})")

    def _fail(self, message):
        if self.failure is None:
            self.failure = f"clock {self.cycle}: {message}"
            self.error(self.failure)
            self.failed.set()
        raise TestFailure(self.failure)

    def pending_work(self):
        trace = self.trace
        return (f"{len(self.volt.queue)} voltage beats and {len(self.trig.queue)} trigger beats queued, "
                f"{self.memory.outstanding()} memory bursts open, {len(trace.dump)} dump beats and "
                f"{self.sink.trailers} trailers so far, last dump beat at clock "
                f"{trace.dump[-1][0] if trace.dump else None}, last read at clock {trace.ar[-1][0] if trace.ar else None}")

    def work_pending(self):
        return not self.volt.idle() or not self.trig.idle() or self.memory.outstanding() > 0

    def error(self, message):
        if len(self.errors) < 200:
            self.log.error(message)
        self.errors.append(message)

    def check_failed(self):
        if self.failure is not None:
            raise TestFailure(self.failure)

    async def cycles(self, count):
        edge = RisingEdge(self.top.clk)
        for _ in range(count):
            await edge
            self.check_failed()

    async def wait_until(self, predicate, limit, what):
        edge = RisingEdge(self.top.clk)
        for _ in range(limit):
            if predicate():
                return
            await edge
            self.check_failed()
        if not predicate():
            raise TestFailure(f"clock {self.cycle}: {what} did not happen within {limit} clocks")
