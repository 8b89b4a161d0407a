"""Dump stream of mfb_vrb_dump, from random reader items against the beats of the Dump stream table."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from vrb_windows import build_of

WATCHDOG_CYCLES = 200000
KIND_DATA, KIND_HEADER, KIND_PACKET, KIND_TRAILER = 0, 1, 2, 3
STATES = 5


def random_dump(rng, build, most_packets=12):
    """Reader items of one dump: start, packets with their data beats when valid, end"""
    items = [{"kind": KIND_HEADER, "data": rng.getrandbits(128), "ref": rng.getrandbits(64)}]
    for _ in range(rng.randint(0, most_packets)):
        state = rng.choice((0, 0, 1, 2, 3, 4))
        items.append({"kind": KIND_PACKET, "index": rng.getrandbits(64),
                      "channel": rng.randrange(build.channels), "beam": rng.randrange(build.beams),
                      "state": state})
        if state == 0:
            items += [{"kind": KIND_DATA, "data": rng.getrandbits(128)} for _ in range(build.data_beats)]
    items.append({"kind": KIND_TRAILER, "cut": rng.randrange(2)})
    return items


def expected_beats(items, sequence):
    """Beats (tdata, tuser, tlast) of one dump under the Dump stream table"""
    beats = []
    counts = [0] * STATES
    for item in items:
        kind = item["kind"]
        if kind == KIND_HEADER:
            beats.append((item["data"], KIND_HEADER, 0))
            beats.append((sequence | item["ref"] << 64, KIND_HEADER, 0))
        elif kind == KIND_PACKET:
            counts[item["state"]] += 1
            beats.append((item["index"] | item["channel"] << 64 | item["beam"] << 80 | item["state"] << 88,
                          KIND_PACKET, 0))
        elif kind == KIND_DATA:
            beats.append((item["data"], KIND_DATA, 0))
        else:
            trailer = sum(count << (16 * state) for state, count in enumerate(counts))
            beats.append((trailer | item["cut"] << 80 | sequence << 96, KIND_TRAILER, 1))
    return beats


class DumpBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = build_of(len(dut.rd_item_channel))
        self.ready_chance = 1.0
        self.valid_chance = 1.0
        self.beats = []
        self.events = {"dump": 0, "cut": 0, "states": [0] * 8}
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rd_item_valid.value = 0
        for name in ("kind", "data", "ref", "index", "channel", "beam", "state", "cut"):
            getattr(dut, f"rd_item_{name}").value = 0
        dut.m_axis_dump_tready.value = 0
        await self.reset()
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.sink())

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await ReadOnly()
        assert not dut.m_axis_dump_tvalid.value, "tvalid in reset"
        assert not dut.dump_item_ready.value, "item ready in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog"
            if not dut.rst_n.value:
                continue
            if dut.m_axis_dump_tvalid.value and dut.m_axis_dump_tready.value:
                self.beats.append((int(dut.m_axis_dump_tdata.value), int(dut.m_axis_dump_tuser.value),
                                   int(dut.m_axis_dump_tlast.value), self.cycle))
            self.events["dump"] += int(dut.dump_cnt_dump.value)
            self.events["cut"] += int(dut.dump_cnt_cut.value)
            if dut.dump_cnt_state_valid.value:
                self.events["states"][int(dut.dump_cnt_state.value)] += 1

    async def sink(self):
        dut = self.dut
        while True:
            dut.m_axis_dump_tready.value = int(self.rng.random() < self.ready_chance)
            await RisingEdge(dut.clk)

    async def send(self, items):
        dut = self.dut
        for item in items:
            while self.rng.random() >= self.valid_chance:
                await RisingEdge(dut.clk)
            dut.rd_item_valid.value = 1
            dut.rd_item_kind.value = item["kind"]
            dut.rd_item_data.value = item.get("data", self.rng.getrandbits(128))
            dut.rd_item_ref.value = item.get("ref", self.rng.getrandbits(64))
            dut.rd_item_index.value = item.get("index", self.rng.getrandbits(64))
            dut.rd_item_channel.value = item.get("channel", 0)
            dut.rd_item_beam.value = item.get("beam", 0)
            dut.rd_item_state.value = item.get("state", self.rng.randrange(8))
            dut.rd_item_cut.value = item.get("cut", self.rng.randrange(2))
            await RisingEdge(dut.clk)
            while not dut.dump_item_ready.value:
                await RisingEdge(dut.clk)
            dut.rd_item_valid.value = 0

    async def wait_idle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        while dut.dump_busy.value:
            await RisingEdge(dut.clk)

    def check(self, expected, label):
        seen = [beat[:3] for beat in self.beats]
        assert len(seen) == len(expected), f"{label}: {len(seen)} beats, expected {len(expected)}"
        for number, (got, want) in enumerate(zip(seen, expected)):
            assert got == want, f"{label}: beat {number} is {got}, expected {want}"
        self.beats.clear()


def tally(dumps):
    states = [0] * 8
    for items in dumps:
        for item in items:
            if item["kind"] == KIND_PACKET:
                states[item["state"]] += 1
    return states


@cocotb.test()
async def test_random_dumps(dut):
    """Random dumps with gaps from the reader and backpressure on the stream."""
    bench = DumpBench(dut, 21)
    await bench.start()
    rng = bench.rng
    sequence = 0
    dumps = []
    for round_number in range(10):
        bench.ready_chance = rng.choice((1.0, 0.6, 0.2))
        bench.valid_chance = rng.choice((1.0, 0.5))
        batch = [random_dump(rng, bench.build) for _ in range(rng.randint(1, 4))]
        await bench.send([item for items in batch for item in items])
        await bench.wait_idle()
        expected = []
        for items in batch:
            expected += expected_beats(items, sequence)
            sequence += 1
        bench.check(expected, f"round {round_number}")
        dumps += batch
    await ClockCycles(dut.clk, 2)
    assert bench.events["dump"] == len(dumps), f"dump events {bench.events['dump']}"
    assert bench.events["cut"] == sum(items[-1]["cut"] for items in dumps), "cut events"
    assert bench.events["states"] == tally(dumps), f"state events {bench.events['states']}"


@cocotb.test()
async def test_empty_dumps(dut):
    """A dump with no packets is three beats, and the sequence number counts every dump."""
    bench = DumpBench(dut, 22)
    await bench.start()
    rng = bench.rng
    batch = [random_dump(rng, bench.build, most_packets=0) for _ in range(5)]
    await bench.send([item for items in batch for item in items])
    await bench.wait_idle()
    expected = []
    for sequence, items in enumerate(batch):
        expected += expected_beats(items, sequence)
    assert len(expected) == 3 * len(batch)
    bench.check(expected, "empty dumps")


@cocotb.test()
async def test_beat_rate(dut):
    """With a free stream and a reader that always offers, one beat leaves every clock."""
    bench = DumpBench(dut, 23)
    await bench.start()
    rng = bench.rng
    batch = [random_dump(rng, bench.build) for _ in range(4)]
    await bench.send([item for items in batch for item in items])
    await bench.wait_idle()
    cycles = [beat[-1] for beat in bench.beats]
    gaps = sum(1 for a, b in zip(cycles, cycles[1:]) if b != a + 1)
    dut._log.info("dump beats: %d in %d clocks", len(cycles), cycles[-1] - cycles[0] + 1)
    assert gaps == 0, f"{gaps} gaps in the dump stream"
    expected = []
    for sequence, items in enumerate(batch):
        expected += expected_beats(items, sequence)
    bench.check(expected, "rate")


@cocotb.test()
async def test_reset_mid_dump(dut):
    """A reset in mid-dump drops the rest of it, and the sequence number starts again from 0."""
    bench = DumpBench(dut, 24)
    await bench.start()
    rng = bench.rng
    bench.ready_chance = 0.5
    first = random_dump(rng, bench.build, most_packets=10)
    sender = cocotb.start_soon(bench.send(first + random_dump(rng, bench.build)))
    await ClockCycles(dut.clk, 12)
    sender.cancel()
    dut.rd_item_valid.value = 0
    await bench.reset()
    bench.beats.clear()
    bench.events = {"dump": 0, "cut": 0, "states": [0] * 8}

    # A start item offered in the first clock after reset
    bench.ready_chance = 1.0
    batch = [random_dump(rng, bench.build) for _ in range(2)]
    await bench.send([item for items in batch for item in items])
    await bench.wait_idle()
    expected = expected_beats(batch[0], 0) + expected_beats(batch[1], 1)
    bench.check(expected, "after reset")
    await ClockCycles(dut.clk, 2)
    assert bench.events["dump"] == 2 and bench.events["states"] == tally(batch), f"events {bench.events}"


@cocotb.test()
async def test_sequence_wrap(dut):
    """The sequence number wraps from 2^32 - 1 to 0, in both the header and the trailer."""
    bench = DumpBench(dut, 25)
    await bench.start()
    rng = bench.rng

    # Four billion dumps take too long to run, so the count is set close to the wrap while idle,
    # in the unit and in its bound checker alike
    dut.dump_sequence.value = (1 << 32) - 2
    dut.u_dump_checker.dumps_sent.value = (1 << 32) - 2
    await RisingEdge(dut.clk)
    batch = [random_dump(rng, bench.build, most_packets=2) for _ in range(3)]
    await bench.send([item for items in batch for item in items])
    await bench.wait_idle()
    expected = []
    for sequence, items in zip(((1 << 32) - 2, (1 << 32) - 1, 0), batch):
        expected += expected_beats(items, sequence)
    bench.check(expected, "wrap")
