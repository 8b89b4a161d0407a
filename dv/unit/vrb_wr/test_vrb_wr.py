"""Write half of the ring-buffer controller: framing, frame state, packet FIFO, ring writes, tags and landed frames"""

import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer, with_timeout

from vrb_wr_model import (
    MASK64, Config, WriteHalfModel, data_address, header_beat, read_build, tag_address, tag_word)

# Write-response latency of the bench's memory; the environment can raise it to find the margin
LATENCY = int(os.environ.get("VRB_WR_LATENCY", "100"))
WATCHDOG_CYCLES = 60000
# While a beam waits only for packets of its open frames, a landing shows within this many edges
LAG_EDGES = 4
DEBUG = bool(os.environ.get("VRB_DEBUG"))
RESP_OKAY = 0
RESP_SLVERR = 2


@dataclass
class Burst:
    address: int
    length: int
    beats: list = field(default_factory=list)
    packet: object = None
    tag: bool = False
    resp: int = RESP_OKAY


class Memory:
    """AXI4 write slave that answers every burst a fixed or drawn number of clocks after its last beat"""

    def __init__(self, dut, rng, latency=LATENCY, spread=0, stall=0.0, fail=None):
        self.dut = dut
        self.rng = rng
        self.latency = latency
        self.spread = spread
        self.stall = stall
        self.failing = fail is not None
        self.fail = fail or (lambda burst: False)
        self.w_blocked = False
        self.addresses = deque()
        self.beats = []
        self.bursts = deque()
        self.answers = deque()
        self.on_burst = None
        self.on_answer = None
        self.last_due = 0
        self.busy_edges = 0
        self.w_edges = 0

    async def run(self):
        dut = self.dut
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_bresp.value = 0
        dut.m_axi_bid.value = 0
        edge = 0
        while True:
            await RisingEdge(dut.clk)
            edge += 1
            if not dut.rst_n.value:
                # The memory is reset with the block and forgets every burst
                self.addresses.clear()
                self.beats = []
                self.bursts.clear()
                self.answers.clear()
                dut.m_axi_bvalid.value = 0
                continue
            if dut.m_axi_awvalid.value and dut.m_axi_awready.value:
                self.addresses.append((int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value)))
                assert int(dut.m_axi_awsize.value) == 4 and int(dut.m_axi_awburst.value) == 1
            if dut.m_axi_wvalid.value and dut.m_axi_wready.value:
                assert int(dut.m_axi_wstrb.value) == 0xFFFF
                self.beats.append(int(dut.m_axi_wdata.value))
                self.w_edges += 1
                if dut.m_axi_wlast.value:
                    self.bursts.append(self.beats)
                    self.beats = []
            if dut.m_axi_bvalid.value and dut.m_axi_bready.value:
                self.on_answer(self.answers.popleft()[1], edge)
            while self.addresses and self.bursts:
                address, length = self.addresses.popleft()
                burst = Burst(address, length, self.bursts.popleft())
                assert len(burst.beats) == length + 1, f"burst at {address:#x} has {len(burst.beats)} beats"
                self.on_burst(burst, edge)
                burst.resp = RESP_SLVERR if self.fail(burst) else RESP_OKAY
                due = max(edge + self.latency + self.rng.randint(0, self.spread), self.last_due + 1)
                self.last_due = due
                self.answers.append((due, burst))
            ready = self.answers and self.answers[0][0] <= edge
            dut.m_axi_bvalid.value = int(bool(ready))
            dut.m_axi_bresp.value = self.answers[0][1].resp if ready else 0
            dut.m_axi_awready.value = int(self.rng.random() >= self.stall)
            dut.m_axi_wready.value = int(not self.w_blocked and self.rng.random() >= self.stall)


class WriteBench:
    def __init__(self, dut, seed, f=3, memory=None, allow_room=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = read_build("large" if len(dut.in_beam_live) == 8 else "small")
        build = self.build
        packet_bytes = build.packet_bytes
        self.config = Config(
            f=f,
            data_base=(MASK64 + 1 - packet_bytes * self.rng.randint(1, 1 << 12)) & MASK64,
            tag_base=self.rng.getrandbits(60) << 4,
            epoch=self.rng.getrandbits(16))
        self.model = WriteHalfModel(build, self.config)
        self.memory = memory or Memory(dut, self.rng)
        self.memory.on_burst = self.burst
        self.memory.on_answer = self.answer
        self.allow_room = allow_room
        self.beats = deque()
        self.data_wait = deque()
        self.tag_wait = deque()
        self.written = []
        self.events = {name: 0 for name in ("framing", "room", "late", "gap", "idle", "pkt", "err")}
        self.lag_edges = 0
        self.most_in_flight = 0
        self.history = deque(maxlen=LAG_EDGES + 1)
        self.edge = 0
        self.enable = 0
        self.start_pulse = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.s_axis_volt_tvalid.value = 0
        dut.s_axis_volt_tuser.value = 0
        dut.s_axis_volt_tdata.value = 0
        dut.regs_enable.value = 0
        dut.regs_start.value = 0
        dut.regs_epoch.value = self.config.epoch
        dut.regs_f.value = self.config.f
        dut.regs_data_base.value = self.config.data_base
        dut.regs_tag_base.value = self.config.tag_base
        cocotb.start_soon(self.memory.run())
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)
            if int(dut.s_axis_volt_tready.value) or int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value):
                raise AssertionError("a port opened within two edges of reset")
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.drive())

    async def reset(self):
        """Reset in mid-traffic: the block and the memory drop everything, and the expectation
        starts again"""
        dut = self.dut
        dut.rst_n.value = 0
        dut.regs_enable.value = 0
        self.beats.clear()
        await ClockCycles(dut.clk, 3)
        self.model = WriteHalfModel(self.build, self.config)
        self.data_wait.clear()
        self.tag_wait.clear()
        self.history.clear()
        self.events = {name: 0 for name in self.events}
        dut.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)
            if int(dut.s_axis_volt_tready.value) or int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value):
                raise AssertionError("a port opened within two edges of reset")
        assert not int(dut.in_beam_live.value) and not int(dut.wr_beam_landed_valid.value)
        assert not int(dut.in_busy.value) and not int(dut.wr_busy.value)

    async def set_enable(self, value):
        self.dut.regs_enable.value = value
        self.dut.regs_start.value = value
        await RisingEdge(self.dut.clk)
        self.dut.regs_start.value = 0

    # Stream
    def packet(self, beam, channel, frame, restart=False, beats=None):
        build = self.build
        self.beats.append((1, header_beat(beam, channel, frame * build.samples, restart)))
        for _ in range(build.beats if beats is None else beats):
            self.beats.append((0, self.rng.getrandbits(128)))

    def raw(self, user, data):
        self.beats.append((user, data))

    async def drive(self):
        dut = self.dut
        while True:
            offered = bool(self.beats)
            if offered:
                user, data = self.beats[0]
                dut.s_axis_volt_tvalid.value = 1
                dut.s_axis_volt_tuser.value = user
                dut.s_axis_volt_tdata.value = data
            else:
                dut.s_axis_volt_tvalid.value = 0
            await RisingEdge(dut.clk)
            if offered and self.beats and dut.s_axis_volt_tready.value:
                self.beats.popleft()

    async def flush(self):
        """Wait until the stream is sent and every write has ended"""
        dut = self.dut
        while self.beats:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 4)
        while int(dut.in_busy.value) or int(dut.wr_busy.value):
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 6)

    # Checks at every edge
    def field(self, signal, beam, width):
        return (int(signal.value) >> (beam * width)) & ((1 << width) - 1)

    async def monitor(self):
        dut = self.dut
        build = self.build
        frame_bits = build.frame_bits
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            edge = self.edge
            model = self.model
            if not dut.rst_n.value:
                continue
            live = int(dut.in_beam_live.value)
            landed_valid = int(dut.wr_beam_landed_valid.value)
            for beam in range(build.beams):
                shown = model.shown[beam]
                assert bool(live >> beam & 1) == shown.live, f"edge {edge}: beam {beam} live"
                if shown.live:
                    newest = self.field(dut.in_beam_newest, beam, frame_bits)
                    start = self.field(dut.in_beam_start, beam, frame_bits)
                    restarts = self.field(dut.in_beam_restarts, beam, 8)
                    assert (newest, start, restarts) == (shown.newest, shown.start, shown.restarts), \
                        f"edge {edge}: beam {beam} state {(newest, start, restarts)} against " \
                        f"{(shown.newest, shown.start, shown.restarts)}"
                exact = model.landed(beam)
                if landed_valid >> beam & 1:
                    landed = self.field(dut.wr_beam_landed, beam, frame_bits)
                    assert exact is not None and landed <= exact, \
                        f"edge {edge}: beam {beam} landed {landed} before its time (exact {exact}, newest " \
                        f"{shown.newest}, start {shown.start}, waiting " \
                        f"{sorted(p.frame for p in model.in_flight if p.beam == beam and not p.ended)[:4]})"
                    assert landed >= shown.start
                    if landed < exact:
                        self.lag_edges += 1
                elif exact is not None:
                    self.lag_edges += 1
            self.check_lag(edge, landed_valid)

            model.snapshot(edge)
            if int(dut.regs_start.value):
                for state in model.beams + model.shown:
                    state.live = False
            if dut.s_axis_volt_tvalid.value and dut.s_axis_volt_tready.value:
                data = int(dut.s_axis_volt_tdata.value)
                if DEBUG:
                    dut._log.info("edge %d beat user %d data %#x", edge, int(dut.s_axis_volt_tuser.value), data)
                if int(dut.s_axis_volt_tuser.value):
                    model.header(edge, data, int(dut.regs_enable.value))
                else:
                    model.data(edge, data)
            room = int(dut.in_cnt_room.value)
            assert not model.room_drop(edge, room), f"edge {edge}: room drop with no header"
            assert self.allow_room or not room, f"edge {edge}: packet dropped for room"
            self.events["framing"] += int(dut.in_cnt_framing.value)
            self.events["room"] += room
            self.events["late"] += int(dut.in_cnt_late.value)
            self.events["gap"] += int(dut.in_cnt_gap.value)
            self.events["idle"] += int(dut.in_cnt_idle.value)
            self.events["pkt"] += int(dut.wr_cnt_pkt.value)
            self.events["err"] += int(dut.wr_cnt_err.value)
            self.most_in_flight = max(self.most_in_flight, int(dut.u_wr.ring_count.value))
            if edge % 64 == 0:
                model.retire_ended()

    def check_lag(self, edge, landed_valid):
        """With no error responses, a beam that has waited only for packets of its open frames for
        LAG_EDGES edges, with no fresh start among them and a landed frame still, shows at least the
        frame that had landed LAG_EDGES edges ago"""
        model = self.model
        now = [(model.landed(beam), model.open_only(beam), model.fresh_edge.get(beam))
               for beam in range(self.build.beams)]
        self.history.append(now)
        if self.memory.failing or len(self.history) <= LAG_EDGES:
            return
        for beam in range(self.build.beams):
            past = self.history[0][beam][0]
            steps = [step[beam] for step in self.history]
            if past is None or steps[-1][0] is None or not all(step[1] and step[2] == steps[0][2] for step in steps):
                continue
            landed = self.field(self.dut.wr_beam_landed, beam, self.build.frame_bits)
            assert landed_valid >> beam & 1 and landed >= past, \
                f"edge {edge}: beam {beam} shows landed {landed if landed_valid >> beam & 1 else None}, " \
                f"but frame {past} had landed {LAG_EDGES} edges before"

    # Memory side
    def burst(self, burst, edge):
        build, config, model = self.build, self.config, self.model
        if burst.length == build.beats - 1:
            assert model.complete, f"edge {edge}: data burst at {burst.address:#x} with no packet complete"
            packet = model.complete.pop(0)
            assert burst.address == data_address(build, config, packet), \
                f"edge {edge}: data burst at {burst.address:#x}, expected {data_address(build, config, packet):#x}"
            assert burst.beats == packet.beats, f"edge {edge}: data of packet {packet} differs"
            burst.packet = packet
            self.data_wait.append(packet)
        else:
            assert burst.length == 0, f"burst of {burst.length + 1} beats"
            assert self.tag_wait, f"edge {edge}: tag written at {burst.address:#x} before any data OKAY"
            packet = self.tag_wait.popleft()
            assert burst.address == tag_address(build, config, packet), \
                f"edge {edge}: tag at {burst.address:#x}, expected {tag_address(build, config, packet):#x}"
            assert burst.beats[0] == tag_word(build, config, packet), f"edge {edge}: tag word of {packet}"
            burst.tag = True
            burst.packet = packet
        self.written.append(burst)

    def answer(self, burst, edge):
        packet = burst.packet
        if not burst.tag:
            assert self.data_wait and self.data_wait[0] is packet
            self.data_wait.popleft()
            if burst.resp == RESP_OKAY:
                self.tag_wait.append(packet)
            else:
                self.model.counts["err"] += 1
                packet.ended = True
        else:
            self.model.counts["err" if burst.resp else "pkt"] += 1
            packet.ended = True

    def check_end(self):
        model = self.model
        assert not model.complete, f"{len(model.complete)} complete packets never written"
        assert not self.data_wait and not self.tag_wait, "writes left unanswered"
        assert all(p.ended for p in model.in_flight), "a packet never ended"
        assert self.events == model.counts, f"counter events {self.events} against {model.counts}"
        # At rest no packet is counted as waiting, and the landed frame is the newest but two
        for beam in range(self.build.beams):
            counts = self.dut.u_wr.g_beam[beam]
            waiting = [int(getattr(counts, name).value) for name in
                       ("count_newest", "count_prev", "count_older", "count_stale")]
            assert waiting == [0, 0, 0, 0], f"beam {beam} still counts packets {waiting} at rest"

        landed_valid = int(self.dut.wr_beam_landed_valid.value)
        for beam in range(self.build.beams):
            exact = model.landed(beam)
            got = self.field(self.dut.wr_beam_landed, beam, self.build.frame_bits) \
                if landed_valid >> beam & 1 else None
            assert got == exact, f"beam {beam} landed {got} at rest, expected {exact}"


def frame_traffic(bench, frames, channels=None, first=None, stragglers=0.1, beams=None):
    """Every beam sends its chosen channels of each frame, in a shuffled order, and a few packets
    of a frame come after the next frame has started"""
    rng = bench.rng
    build = bench.build
    beams = list(range(build.beams)) if beams is None else beams
    chosen = list(range(build.channels)) if channels is None else channels
    start = {beam: (rng.getrandbits(40) if first is None else first) for beam in beams}
    held = {beam: [] for beam in beams}
    for step in range(frames):
        for beam in beams:
            order = [(beam, channel, start[beam] + step) for channel in chosen]
            rng.shuffle(order)
            late = [packet for packet in order if rng.random() < stragglers]
            keep = [packet for packet in order if packet not in late]
            sent = held[beam] + keep
            rng.shuffle(sent)
            first_new = [p for p in keep[:2]]
            for packet in first_new + [p for p in sent if p not in first_new]:
                bench.packet(*packet)
            held[beam] = late
    for beam in beams:
        for packet in held[beam]:
            bench.packet(*packet)


async def run_bench(bench, body):
    await bench.start()
    await bench.set_enable(1)
    await with_timeout(body(), WATCHDOG_CYCLES * 10, "ns")
    await with_timeout(bench.flush(), WATCHDOG_CYCLES * 10, "ns")
    bench.dut._log.info("counts %s, landed behind the definition on %d beam-edges", bench.model.counts,
                        bench.lag_edges)
    bench.check_end()


@cocotb.test()
async def test_full_rate(dut):
    """Back-to-back packets of every beam with 100 clocks of write latency: nothing dropped"""
    bench = WriteBench(dut, seed=cocotb.RANDOM_SEED)
    build = bench.build
    channels = None if build.channels <= 16 else sorted(bench.rng.sample(range(build.channels), 24))

    async def body():
        frame_traffic(bench, frames=10 if build.beams <= 2 else 3, channels=channels)
        while bench.beats:
            await RisingEdge(dut.clk)

    await run_bench(bench, body)
    written = sum(1 for burst in bench.written if burst.tag)
    dut._log.info("%d packets written, W busy on %d edges, at most %d packets in flight of %d",
                  written, bench.memory.w_edges, bench.most_in_flight, build.wr_packets)
    assert bench.model.counts["pkt"] == written > 0


@cocotb.test()
async def test_write_errors(dut):
    """Error responses on data and tag bursts: no tag after a failed data burst, every error counted"""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    memory = Memory(dut, rng, latency=40, spread=30, stall=0.1,
                    fail=lambda burst: rng.random() < 0.15)
    bench = WriteBench(dut, seed=cocotb.RANDOM_SEED + 1, memory=memory, allow_room=True)
    build = bench.build
    channels = sorted(bench.rng.sample(range(build.channels), min(build.channels, 12)))

    async def body():
        frame_traffic(bench, frames=8, channels=channels)
        while bench.beats:
            await RisingEdge(dut.clk)

    await run_bench(bench, body)
    assert bench.model.counts["err"] > 0 and bench.model.counts["pkt"] > 0


@cocotb.test()
async def test_framing(dut):
    """Short, malformed, stray, late, gap, restart and disabled packets among good ones"""
    bench = WriteBench(dut, seed=cocotb.RANDOM_SEED + 2, f=2)
    build = bench.build
    rng = bench.rng
    beats = build.beats

    async def body():
        # Stray beats straight after reset, and a packet whose header comes while disabled
        bench.raw(0, 1)
        bench.raw(0, 2)
        newest = {beam: rng.getrandbits(30) + 8 for beam in range(build.beams)}
        for step in range(300):
            beam = rng.randrange(build.beams)
            channel = rng.randrange(build.channels)
            choice = rng.random()
            frame = newest[beam]
            if choice < 0.08:
                bench.packet(beam, channel, frame, beats=rng.randrange(beats))
            elif choice < 0.12:
                bench.raw(1, header_beat(rng.choice([build.beams, 255]), channel, frame * build.samples))
                for _ in range(rng.randrange(beats + 3)):
                    bench.raw(0, rng.getrandbits(128))
            elif choice < 0.15:
                bench.raw(1, header_beat(beam, build.channels + rng.randrange(8), frame * build.samples))
            elif choice < 0.18:
                bench.raw(1, header_beat(beam, channel, frame * build.samples + 1 + rng.randrange(build.samples - 1)))
                bench.raw(0, 5)
            elif choice < 0.22:
                bench.packet(beam, channel, frame)
                for _ in range(1 + rng.randrange(3)):
                    bench.raw(0, rng.getrandbits(128))
            elif choice < 0.27:
                bench.packet(beam, channel, frame - 2 - rng.randrange(5))
            elif choice < 0.32:
                newest[beam] += 2 + rng.randrange(9)
                bench.packet(beam, channel, newest[beam])
            elif choice < 0.35:
                newest[beam] = max(0, newest[beam] - rng.randrange(20)) if rng.random() < 0.7 else newest[beam] + 50
                bench.packet(beam, channel, newest[beam], restart=True)
            elif choice < 0.6:
                newest[beam] += 1
                bench.packet(beam, channel, newest[beam])
            else:
                bench.packet(beam, channel, frame - rng.randrange(2))
            if step in (120, 220):
                # Disable, let the packets in flight land, then start afresh with a new epoch
                while bench.beats:
                    await RisingEdge(dut.clk)
                await bench.set_enable(0)
                for _ in range(5):
                    bench.packet(beam, channel, newest[beam])
                await bench.flush()
                await bench.set_enable(1)
            while len(bench.beats) > 40:
                await RisingEdge(dut.clk)
        bench.packet(0, 0, newest[0] + 1)
        while bench.beats:
            await RisingEdge(dut.clk)

    await run_bench(bench, body)
    counts = bench.model.counts
    assert all(counts[name] > 0 for name in ("framing", "late", "gap", "idle", "pkt")), counts


@cocotb.test()
async def test_room(dut):
    """With W held off, two packets wait in the FIFO and every later one is dropped for room"""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    memory = Memory(dut, rng)
    memory.w_blocked = True
    bench = WriteBench(dut, seed=cocotb.RANDOM_SEED + 3, memory=memory, allow_room=True)
    build = bench.build

    async def body():
        for frame in range(12):
            bench.packet(frame % build.beams, frame % build.channels, 100 + frame)
        while bench.beats:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 20)
        assert bench.model.counts["room"] == 10, bench.model.counts
        assert not any(p.dropped for p in bench.model.in_flight[:2])
        memory.w_blocked = False

    await run_bench(bench, body)
    assert sum(1 for burst in bench.written if burst.tag) == 2


@cocotb.test()
async def test_landed_random(dut):
    """Landed frames never ahead of the definition, under drawn latencies, stalls and errors"""
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    memory = Memory(dut, rng, latency=1, spread=150, stall=0.2, fail=lambda burst: rng.random() < 0.03)
    bench = WriteBench(dut, seed=cocotb.RANDOM_SEED + 4, f=4, memory=memory, allow_room=True)
    build = bench.build

    async def body():
        for _ in range(4):
            channels = sorted(rng.sample(range(build.channels), rng.randint(1, min(build.channels, 8))))
            frame_traffic(bench, frames=6, channels=channels, stragglers=0.3)
            beam = rng.randrange(build.beams)
            bench.packet(beam, 0, rng.getrandbits(20), restart=True)
            while len(bench.beats) > 20:
                await RisingEdge(dut.clk)
        while bench.beats:
            await RisingEdge(dut.clk)

    await run_bench(bench, body)


@cocotb.test()
async def test_landed_in_write_order(dut):
    """A frame lands only with the tag response of its last packet, even when a later header is
    dropped for room while that tag still waits for its data's response"""
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    memory = Memory(dut, rng)
    bench = WriteBench(dut, seed=cocotb.RANDOM_SEED + 5, memory=memory, allow_room=True)
    build = bench.build
    frame = 1000

    async def body():
        bench.packet(0, 0, frame)
        while not bench.written:
            await RisingEdge(dut.clk)
        memory.w_blocked = True
        bench.packet(0, 1, frame + 1)
        bench.packet(0, 2, frame + 1)
        bench.packet(0, 3, frame + 2)
        while bench.beats:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 10)
        assert bench.model.counts["room"] == 1, bench.model.counts
        first = bench.model.in_flight[0]
        assert first.frame == frame and not first.ended
        memory.w_blocked = False
        while not first.ended:
            await RisingEdge(dut.clk)
        # The monitor has shown that nothing landed before; the frame must land soon after
        for clocks in range(1, 9):
            await RisingEdge(dut.clk)
            if int(dut.wr_beam_landed_valid.value) & 1:
                break
        landed = bench.field(dut.wr_beam_landed, 0, build.frame_bits)
        assert int(dut.wr_beam_landed_valid.value) & 1 and landed == frame, \
            f"frame {frame} not landed 8 clocks after its tag response (landed {landed})"
        dut._log.info("frame %d landed %d clocks after its tag response", frame, clocks)

    await run_bench(bench, body)


@cocotb.test()
async def test_reset_in_flight(dut):
    """A reset with packets in the FIFO and writes in flight clears the frame state, and the
    write half then runs as after the first reset"""
    bench = WriteBench(dut, seed=cocotb.RANDOM_SEED + 6)
    build = bench.build
    channels = None if build.channels <= 16 else list(range(12))

    async def body():
        frame_traffic(bench, frames=4, channels=channels)
        await ClockCycles(dut.clk, 150)
        # Reset in the middle of a packet's way out of the FIFO, so that no place or beat count
        # can carry over
        while not int(dut.u_in.read_index.value):
            await RisingEdge(dut.clk)
        assert bench.written and int(dut.wr_busy.value), "no write in flight at the reset"
        await bench.reset()
        await bench.set_enable(1)
        frame_traffic(bench, frames=3, channels=channels)
        while bench.beats:
            await RisingEdge(dut.clk)

    await run_bench(bench, body)
    assert bench.model.counts["pkt"] > 0
