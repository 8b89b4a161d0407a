"""Reader environment: window items, frame state, an AXI read responder, the item monitor and a rule model."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

MASK64 = (1 << 64) - 1
MASK128 = (1 << 128) - 1

# Build sizes from the interface specification
BUILDS = {
    "small": dict(beams=2, channels=16, samples=16, beats=4, max_packets=8, read_ahead=4),
    "large": dict(beams=8, channels=1024, samples=64, beats=16, max_packets=32, read_ahead=8),
}

KIND_DATA = 0
KIND_HEADER = 1
KIND_PACKET = 2
KIND_TRAILER = 3

VALID = 0
EXPIRED = 1
MISSING = 2
UNWRITTEN = 3
READ_ERROR = 4
STATE_NAMES = {VALID: "valid", EXPIRED: "expired", MISSING: "missing", UNWRITTEN: "not written",
               READ_ERROR: "read error"}

TAG_MAGIC = 0x5654
RESP_OKAY = 0
RESP_SLVERR = 2

# A dump that makes no item for this many clocks has hung. The longest quiet stretch of the
# passing tests is a wait of a few thousand clocks.
WATCHDOG_CYCLES = 20000

# The reader decides to read a packet from the frame state a few clocks before its tag read
# goes out, so a change of restart count this close to the read may leave either outcome.
ISSUE_SLACK = 8


@dataclass
class Beam:
    live: bool = False
    newest: int = 0
    start: int = 0
    restarts: int = 0
    landed_valid: bool = False
    landed: int = 0

    def copy(self):
        return Beam(self.live, self.newest, self.start, self.restarts, self.landed_valid, self.landed)


@dataclass
class Window:
    channel: int
    frame: int
    frames: int
    cut: bool = False


@dataclass
class Dump:
    beam: int
    windows: list
    words: int = 0
    ref: int = 0

    def packets(self):
        for window in self.windows:
            for frame in range(window.frame, window.frame + window.frames):
                yield window.channel, frame


@dataclass
class ReadBurst:
    cycle: int
    address: int
    length: int
    beats: list = field(default_factory=list)


class RdBench:
    def __init__(self, dut, seed=1, f=4, epoch=0x1D2E, wait_limit=0x10000):
        self.dut = dut
        self.random = random.Random(seed)
        self.build_name = "large" if len(dut.in_beam_live) == 8 else "small"
        build = BUILDS[self.build_name]
        self.beams = build["beams"]
        self.channels = build["channels"]
        self.samples = build["samples"]
        self.data_beats = build["beats"]
        self.max_packets = build["max_packets"]
        self.read_ahead = build["read_ahead"]
        self.frame_bits = 64 - (self.samples.bit_length() - 1)
        self.packet_bytes = 4 * self.samples

        self.f = f
        self.epoch = epoch
        self.wait_limit = wait_limit
        self.enable = 1
        self.data_base = 0x0000_0004_0000_0000 - 16 * self.packet_bytes
        self.tag_base = 0x0000_0000_7FFF_F000
        self.state = [Beam() for _ in range(self.beams)]

        # memory and responder
        self.memory = {}
        self.error_addresses = set()
        self.latency = 100
        self.r_gap = 0.0
        self.ar_stall = 0.0
        self.bursts = []
        self.open_bursts = []
        self.r_beat = None

        # window items, item sink
        self.dumps = []
        self.win_queue = []
        self.win_current = None
        self.win_gap = 0.0
        self.item_stall = 0.0
        self.items = []
        self.item_ready = 1
        self.win_accepts = []

        # observations
        self.cycle = 0
        self.history = {}
        self.enable_history = {}
        self.waiting_cycles = []
        self.busy_cycles = []
        self.err_pulses = 0
        self.last_item_cycle = 0
        self.hooks = []
        self.errors = []
        self.in_reset = False
        self.released = 0
        self.r_beats_total = 0
        self.r_first = None
        self.r_last = None

    # address arithmetic of the ring
    def slot(self, beam, channel, frame):
        return (beam * (1 << self.f) + frame % (1 << self.f)) * self.channels + channel

    def tag_address(self, beam, channel, frame):
        return (self.tag_base + self.slot(beam, channel, frame) * 16) & MASK64

    def data_address(self, beam, channel, frame):
        return (self.data_base + self.slot(beam, channel, frame) * self.packet_bytes) & MASK64

    def tag_word(self, beam, channel, frame, restarts, epoch=None):
        epoch = self.epoch if epoch is None else epoch
        return ((frame * self.samples) & MASK64) | (channel << 64) | (beam << 80) | (epoch << 88) \
            | ((restarts & 0xFF) << 104) | (TAG_MAGIC << 112)

    def write_packet(self, beam, channel, frame, restarts=None, tag=None):
        """Store a packet as the writer would: random data, then its tag."""
        restarts = self.state[beam].restarts if restarts is None else restarts
        base = self.data_address(beam, channel, frame)
        for beat in range(self.data_beats):
            self.memory[base + 16 * beat] = self.random.getrandbits(128)
        word = self.tag_word(beam, channel, frame, restarts) if tag is None else tag
        self.memory[self.tag_address(beam, channel, frame)] = word

    def read_word(self, address):
        return self.memory.get(address & MASK64, 0)

    # frame state
    def set_beam(self, beam, **fields):
        for name, value in fields.items():
            setattr(self.state[beam], name, value)
        self._drive_state()

    def restart(self, beam, frame):
        state = self.state[beam]
        state.restarts = (state.restarts + 1) & 0xFF
        state.newest = frame
        state.start = frame
        state.landed_valid = False
        self._drive_state()

    def _drive_state(self):
        dut = self.dut
        width = self.frame_bits
        live = newest = start = restarts = landed_valid = landed = 0
        for beam, state in enumerate(self.state):
            live |= int(state.live) << beam
            newest |= state.newest << (beam * width)
            start |= state.start << (beam * width)
            restarts |= state.restarts << (beam * 8)
            landed_valid |= int(state.landed_valid) << beam
            landed |= state.landed << (beam * width)
        dut.in_beam_live.value = live
        dut.in_beam_newest.value = newest
        dut.in_beam_start.value = start
        dut.in_beam_restarts.value = restarts
        dut.wr_beam_landed_valid.value = landed_valid
        dut.wr_beam_landed.value = landed

    def _drive_regs(self):
        dut = self.dut
        dut.regs_enable.value = self.enable
        dut.regs_epoch.value = self.epoch
        dut.regs_f.value = self.f
        dut.regs_data_base.value = self.data_base
        dut.regs_tag_base.value = self.tag_base
        dut.regs_wait_limit.value = self.wait_limit

    def _drive_idle(self):
        dut = self.dut
        dut.trig_win_valid.value = 0
        dut.trig_win_start.value = 0
        dut.trig_win_words.value = 0
        dut.trig_win_ref.value = 0
        dut.trig_win_beam.value = 0
        dut.trig_win_channel.value = 0
        dut.trig_win_frame.value = 0
        dut.trig_win_frames.value = 1
        dut.trig_win_cut.value = 0
        dut.trig_win_last.value = 0
        dut.dump_item_ready.value = 0
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0
        dut.m_axi_rid.value = 0

    # start-up and reset
    async def start(self, reset_cycles=5):
        dut = self.dut
        # an edge on rst_n, so the asynchronous reset acts before the first clock edge
        dut.clk.value = 0
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        self._drive_regs()
        self._drive_state()
        self._drive_idle()
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())

    async def reset(self, cycles=4):
        """Reset in mid-traffic: the responder and the window source are reset alongside."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            for name in ("rd_win_ready", "rd_item_valid", "m_axi_arvalid", "m_axi_rready", "rd_busy"):
                self.check(int(getattr(dut, name).value) == 0, f"{name} high during reset")
        self._drive_idle()
        self.open_bursts = []
        self.r_beat = None
        self.win_queue = []
        self.win_current = None
        self.dumps = []
        self.items = []
        self.bursts = []
        self.win_accepts = []
        dut.rst_n.value = 1
        self.in_reset = False
        self.released = self.cycle

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])

    # window items of a dump
    def queue_dump(self, dump):
        self.dumps.append(dump)
        self.win_queue.append(dict(start=1, words=dump.words, ref=dump.ref, beam=dump.beam, channel=0,
                                   frame=0, frames=1, cut=0, last=0))
        for n, window in enumerate(dump.windows):
            self.win_queue.append(dict(start=0, words=0, ref=0, beam=dump.beam, channel=window.channel,
                                       frame=window.frame, frames=window.frames, cut=int(window.cut),
                                       last=int(n == len(dump.windows) - 1)))

    def add_hook(self, hook):
        """A hook runs at every clock, before the inputs are driven, until it returns True."""
        self.hooks.append(hook)

    # one pass a clock: drive for the next rising edge, then watch what it accepts
    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            self.hooks = [hook for hook in self.hooks if not hook(self)]
            self._drive_regs()
            self._drive_windows()
            self._drive_responder()
            dut.m_axi_arready.value = int(self.random.random() >= self.ar_stall)
            self.item_ready = int(self.random.random() >= self.item_stall)
            dut.dump_item_ready.value = self.item_ready
            self.history[self.cycle] = [beam.copy() for beam in self.state]
            self.enable_history[self.cycle] = self.enable
            await ReadOnly()
            self._watch()

    def _drive_windows(self):
        dut = self.dut
        if self.win_current is None and self.win_queue and self.random.random() >= self.win_gap:
            self.win_current = self.win_queue.pop(0)
        item = self.win_current
        dut.trig_win_valid.value = int(item is not None)
        if item is not None:
            dut.trig_win_start.value = item["start"]
            dut.trig_win_words.value = item["words"]
            dut.trig_win_ref.value = item["ref"]
            dut.trig_win_beam.value = item["beam"]
            dut.trig_win_channel.value = item["channel"]
            dut.trig_win_frame.value = item["frame"]
            dut.trig_win_frames.value = item["frames"]
            dut.trig_win_cut.value = item["cut"]
            dut.trig_win_last.value = item["last"]

    def _drive_responder(self):
        dut = self.dut
        if self.r_beat is None and self.open_bursts and self.random.random() >= self.r_gap:
            burst = self.open_bursts[0]
            if self.cycle >= burst.cycle + self.latency:
                beat = len(burst.beats)
                address = burst.address + 16 * beat
                resp = RESP_SLVERR if address in self.error_addresses else RESP_OKAY
                self.r_beat = (burst, self.read_word(address), resp, beat == burst.length)
        if self.r_beat is None:
            dut.m_axi_rvalid.value = 0
        else:
            _, data, resp, last = self.r_beat
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = int(last)

    def _watch(self):
        dut = self.dut
        cycle = self.cycle
        if int(dut.trig_win_valid.value) and int(dut.rd_win_ready.value):
            self.win_accepts.append(cycle)
            self.win_current = None
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            burst = ReadBurst(cycle, int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value))
            self.check(int(dut.m_axi_arsize.value) == 4, "read beat size is not 16 bytes")
            self.check(int(dut.m_axi_arburst.value) == 1, "read burst is not INCR")
            self.check(int(dut.m_axi_arid.value) == 0, "read ID is not zero")
            self.check(burst.length in (0, self.data_beats - 1), f"read burst of {burst.length + 1} beats")
            self.bursts.append(burst)
            self.open_bursts.append(burst)
        # the ports open at the second clock after reset
        if cycle > self.released + 1 and int(dut.rst_n.value):
            self.check(int(dut.m_axi_rready.value) == 1, "rready low out of reset")
        if self.r_beat is not None and int(dut.m_axi_rready.value):
            burst, data, resp, last = self.r_beat
            burst.beats.append((cycle, data, resp))
            self.r_beats_total += 1
            self.r_first = cycle if self.r_first is None else self.r_first
            self.r_last = cycle
            if last:
                self.open_bursts.pop(0)
            self.r_beat = None
        if int(dut.rd_item_valid.value) and self.item_ready:
            self.items.append(dict(
                cycle=cycle, kind=int(dut.rd_item_kind.value), data=int(dut.rd_item_data.value),
                ref=int(dut.rd_item_ref.value), index=int(dut.rd_item_index.value),
                channel=int(dut.rd_item_channel.value), beam=int(dut.rd_item_beam.value),
                state=int(dut.rd_item_state.value), cut=int(dut.rd_item_cut.value)))
            self.last_item_cycle = cycle
        if int(dut.rd_waiting.value):
            self.waiting_cycles.append(cycle)
        if int(dut.rd_busy.value):
            self.busy_cycles.append(cycle)
        self.err_pulses += int(dut.rd_cnt_rd_err.value)

    # waiting for the dumps to end
    def trailers(self):
        return sum(1 for item in self.items if item["kind"] == KIND_TRAILER)

    async def drain(self, dumps=None):
        dumps = len(self.dumps) if dumps is None else dumps
        start = self.cycle
        packets = sum(len(list(dump.packets())) for dump in self.dumps)
        most_items = 2 * len(self.dumps) + packets * (1 + self.data_beats)
        most_cycles = WATCHDOG_CYCLES + packets * (self.latency + 4 * (self.data_beats + 1))
        while self.trailers() < dumps:
            await RisingEdge(self.dut.clk)
            quiet = self.cycle - max(self.last_item_cycle, start)
            if quiet > WATCHDOG_CYCLES:
                self.check(False, f"no item for {quiet} clocks, {self.trailers()} of {dumps} dumps done")
                break
            # a reader that repeats items never goes quiet, so the items and clocks are bounded too
            if len(self.items) > most_items or self.cycle - start > most_cycles:
                self.check(False, f"{len(self.items)} items in {self.cycle - start} clocks, {self.trailers()} of "
                                  f"{dumps} dumps done")
                break
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.check(not int(self.dut.rd_busy.value), "rd_busy still set after the last trailer")

    # the read rules, from the specification
    def expired(self, state, beam, frame):
        beam_state = state[beam]
        if not beam_state.live:
            return False
        return frame < beam_state.start or beam_state.newest - frame > (1 << self.f) - 1

    def landed(self, state, beam, frame):
        beam_state = state[beam]
        return beam_state.live and beam_state.landed_valid and frame <= beam_state.landed

    def check_dumps(self):
        """Compare every item with the rules applied at the clocks where the reader saw the frame state."""
        outcomes = []
        items = list(self.items)
        pairs = [(self.bursts[n], self.bursts[n + 1]) for n in range(0, len(self.bursts) - 1, 2)]
        self.check(len(self.bursts) % 2 == 0, f"{len(self.bursts)} read bursts, not tag and data pairs")
        pair_at = 0
        position = 0
        accept_at = 0

        def next_item(kind):
            nonlocal position
            if position >= len(items):
                self.check(False, f"item {position} missing, expected kind {kind}")
                return None
            item = items[position]
            position += 1
            self.check(item["kind"] == kind, f"item {position - 1} of kind {item['kind']}, expected {kind}")
            return item

        for dump in self.dumps:
            header = next_item(KIND_HEADER)
            if header is None:
                break
            self.check(header["data"] == dump.words and header["ref"] == dump.ref, "header item fields")
            dump_start = self.win_accepts[accept_at] if accept_at < len(self.win_accepts) else header["cycle"]
            accept_at += 1
            waits = [cycle for cycle in self.waiting_cycles if cycle >= dump_start]
            wait_start = waits[0] if waits else None
            window_at = {}
            for window in dump.windows:
                window_at[window.channel] = self.win_accepts[min(accept_at, len(self.win_accepts) - 1)]
                accept_at += 1
            for channel, frame in dump.packets():
                item = next_item(KIND_PACKET)
                if item is None:
                    return outcomes
                where = f"beam {dump.beam} channel {channel} frame {frame}"
                self.check(item["index"] == (frame * self.samples) & MASK64 and item["channel"] == channel
                           and item["beam"] == dump.beam, f"packet item {item} is not {where}")
                read = None
                if pair_at < len(pairs) and pairs[pair_at][0].address == self.tag_address(dump.beam, channel, frame):
                    read = pairs[pair_at]
                    pair_at += 1
                expected, data = self._outcome(dump, channel, frame, read, item, wait_start, window_at[channel])
                self.check(item["state"] in expected,
                           f"{where}: state {STATE_NAMES.get(item['state'])}, expected "
                           f"{' or '.join(STATE_NAMES[state] for state in sorted(expected))}")
                outcomes.append((channel, frame, item["state"], read is not None))
                if item["state"] == VALID:
                    for beat in range(self.data_beats):
                        data_item = next_item(KIND_DATA)
                        if data_item is None:
                            return outcomes
                        if data is not None:
                            self.check(data_item["data"] == data[beat], f"{where}: data beat {beat}")
            trailer = next_item(KIND_TRAILER)
            if trailer is not None:
                self.check(trailer["cut"] == int(any(window.cut for window in dump.windows)), "trailer cut flag")
        self.check(position == len(items), f"{len(items) - position} items after the last trailer")
        self.check(pair_at == len(pairs), f"{len(pairs) - pair_at} reads that belong to no visited packet")
        return outcomes

    def _outcome(self, dump, channel, frame, read, item, wait_start, visible):
        """States that the rules allow for one packet, and its data when it may be valid.

        A decision before the read rests on the frame state of some clock between the packet's
        window item and its packet item (or its tag read), and the tests keep that state still
        wherever they expect one outcome."""
        beam = dump.beam
        if read is None:
            allowed = set()
            for cycle in range(visible, item["cycle"] + 1):
                state = self.history.get(cycle)
                if state is None:
                    continue
                if self.expired(state, beam, frame):
                    allowed.add(EXPIRED)
                elif not self.landed(state, beam, frame):
                    disabled = not self.enable_history.get(cycle, 1)
                    spent = wait_start is not None and cycle + 2 >= wait_start + self.wait_limit
                    if disabled or spent or self.wait_limit == 0:
                        allowed.add(UNWRITTEN)
            self.check(allowed, f"beam {beam} channel {channel} frame {frame} neither expired nor given up "
                                f"at any clock, but not read")
            return allowed, None

        tag_burst, data_burst = read
        self.check(tag_burst.length == 0 and data_burst.length == self.data_beats - 1, "read pair lengths")
        self.check(data_burst.address == self.data_address(beam, channel, frame),
                   f"data read at {data_burst.address:#x}")
        issue_cycles = [cycle for cycle in range(max(visible, tag_burst.cycle - ISSUE_SLACK), tag_burst.cycle + 1)
                        if cycle in self.history]
        self.check(any(self.landed(self.history[cycle], beam, frame) or self.expired(self.history[cycle], beam, frame)
                       for cycle in issue_cycles),
                   f"beam {beam} channel {channel} frame {frame} read before it landed")
        if len(data_burst.beats) != self.data_beats or len(tag_burst.beats) != 1:
            self.check(False, "read burst not complete")
            return set(), None
        last = data_burst.beats[-1][0]
        recheck = self.history[last + 1]
        allowed = set()
        data = None
        for restarts in {self.history[cycle][beam].restarts for cycle in issue_cycles}:
            if self.expired(recheck, beam, frame) or recheck[beam].restarts != restarts:
                allowed.add(EXPIRED)
            elif any(resp & 2 for _, _, resp in tag_burst.beats + data_burst.beats):
                allowed.add(READ_ERROR)
            elif tag_burst.beats[0][1] != self.tag_word(beam, channel, frame, restarts):
                allowed.add(MISSING)
            else:
                # memory may have been rewritten since, so the beats as returned are the reference
                allowed.add(VALID)
                data = [value for _, value, _ in data_burst.beats]
        return allowed, data
