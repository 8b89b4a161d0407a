"""Decimator unit tests: slot order, level sums, pad marks, series framing and slot credits"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

RAW_W = 16
DESC_W = 83

# levels -> block length
BLOCKS = {4: 256, 6: 1024}


class Build:
    def __init__(self, dut):
        self.lsamp_w = len(dut.dec_slot_data)
        self.levels = self.lsamp_w - RAW_W + 1
        self.block = BLOCKS[self.levels]
        self.beats = self.block // 4
        self.slots = 2 * self.block - (self.block >> (self.levels - 1))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def expected_slots(build, samples, pads):
    """Post-order slots of one block, from the definition of the levels"""
    slots = []
    for j in range(build.block):
        slots.append((0, j, samples[j], pads[j]))
        level = 1
        while level < build.levels and (j + 1) % (1 << level) == 0:
            width = 1 << level
            pos = (j + 1) // width - 1
            span = range(pos * width, (pos + 1) * width)
            slots.append((level, pos, sum(samples[i] for i in span), any(pads[i] for i in span)))
            level += 1
    return slots


class Block:
    def __init__(self, build, rng, short_from=None, extreme=False):
        self.desc = rng.getrandbits(DESC_W)
        self.bank = rng.getrandbits(1)
        if extreme:
            self.samples = [rng.choice([-32768, 32767]) for _ in range(build.block)]
        else:
            self.samples = [rng.randint(-32768, 32767) for _ in range(build.block)]
        self.short = short_from is not None
        self.pads = [False] * build.block
        if self.short:
            for j in range(short_from * 4, build.block):
                self.samples[j] = 0
                self.pads[j] = True

    def beats(self, build):
        for n in range(build.beats):
            word = 0
            for lane in range(4):
                word |= (self.samples[4 * n + lane] & 0xFFFF) << (16 * lane)
            last = n == build.beats - 1
            yield word, self.pads[4 * n], last, self.short and last


class Bench:
    def __init__(self, dut, rng, latency=12, fifo_depth=64):
        self.dut = dut
        self.rng = rng
        self.build = Build(dut)
        self.latency = latency
        self.fifo_depth = fifo_depth
        self.fifo_fill = 0
        self.slots = []
        self.issue_cycles = []
        self.cycle = 0
        self.max_in_flight = 0
        self.bundle_chance = 0.5
        self.drain_chance = 0.5
        self.smp_gap = 0.0
        self.ser_gap = 0.0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ingest_smp_valid.value = 0
        dut.ingest_smp_data.value = 0
        dut.ingest_smp_pad.value = 0
        dut.ingest_smp_last.value = 0
        dut.ingest_smp_short.value = 0
        dut.ctx_ser_valid.value = 0
        dut.ctx_ser_desc.value = 0
        dut.ctx_ser_bank.value = 0
        dut.clus_fifo_free.value = self.fifo_depth
        dut.time_slot_done.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    async def wait_ready(self, ready, what, limit=50000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if ready.value == 1:
                return
        raise AssertionError(f"{what} not taken in {limit} clocks")

    async def drive_samples(self, blocks):
        dut = self.dut
        for block in blocks:
            for word, pad, last, short in block.beats(self.build):
                while self.rng.random() < self.smp_gap:
                    dut.ingest_smp_valid.value = 0
                    await RisingEdge(dut.clk)
                dut.ingest_smp_valid.value = 1
                dut.ingest_smp_data.value = word
                dut.ingest_smp_pad.value = int(pad)
                dut.ingest_smp_last.value = int(last)
                dut.ingest_smp_short.value = int(short)
                await self.wait_ready(dut.ingest_smp_ready, "sample beat")
        dut.ingest_smp_valid.value = 0

    async def drive_series(self, blocks):
        dut = self.dut
        for block in blocks:
            while self.rng.random() < self.ser_gap:
                dut.ctx_ser_valid.value = 0
                await RisingEdge(dut.clk)
            dut.ctx_ser_valid.value = 1
            dut.ctx_ser_desc.value = block.desc
            dut.ctx_ser_bank.value = block.bank
            await self.wait_ready(dut.ctx_ser_ready, "series descriptor")
        dut.ctx_ser_valid.value = 0

    async def downstream(self):
        """Fixed-latency pipeline to the time unit and a clustering FIFO drained at random"""
        dut = self.dut
        pipe = [False] * self.latency
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            valid = dut.dec_slot_valid.value == 1
            if valid:
                self.slots.append(
                    (
                        int(dut.dec_slot_level.value),
                        int(dut.dec_slot_pos.value),
                        signed(int(dut.dec_slot_data.value), self.build.lsamp_w),
                        bool(dut.dec_slot_pad.value),
                        bool(dut.dec_slot_first.value),
                        bool(dut.dec_slot_last.value),
                        int(dut.dec_slot_desc.value),
                        int(dut.dec_slot_bank.value),
                        bool(dut.dec_slot_short.value),
                    )
                )
                self.issue_cycles.append(self.cycle)
            done = pipe.pop(0)
            pipe.append(valid)
            in_flight = sum(pipe)
            self.max_in_flight = max(self.max_in_flight, in_flight)
            if done and self.rng.random() < self.bundle_chance:
                self.fifo_fill += 1
            assert self.fifo_fill <= self.fifo_depth, "clustering FIFO overflow"
            if self.fifo_fill and self.rng.random() < self.drain_chance:
                self.fifo_fill -= 1
            # Every slot in flight may still need a place
            assert in_flight + self.fifo_fill <= self.fifo_depth + 1, "credit exceeded"
            dut.time_slot_done.value = int(done)
            dut.clus_fifo_free.value = self.fifo_depth - self.fifo_fill

    async def run(self, blocks, timeout=None):
        cocotb.start_soon(self.downstream())
        cocotb.start_soon(self.drive_series(blocks))
        cocotb.start_soon(self.drive_samples(blocks))
        want = len(blocks) * self.build.slots
        limit = timeout or want * 20 + 2000
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if len(self.slots) >= want:
                break
        await ClockCycles(self.dut.clk, self.latency + 4)
        assert len(self.slots) == want, f"{len(self.slots)} slots issued, {want} expected"

    def check(self, blocks):
        build = self.build
        for number, block in enumerate(blocks):
            got = self.slots[number * build.slots : (number + 1) * build.slots]
            want = expected_slots(build, block.samples, block.pads)
            for index, (slot, ref) in enumerate(zip(got, want)):
                level, pos, data, pad, first, last, desc, bank, short = slot
                assert (level, pos) == ref[:2], f"block {number} slot {index}: {slot[:2]} != {ref[:2]}"
                assert data == ref[2], f"block {number} slot {index} level {level} pos {pos}: {data} != {ref[2]}"
                assert pad == ref[3], f"block {number} slot {index}: pad {pad}"
                assert first == (index == 0), f"block {number} slot {index}: first {first}"
                assert last == (index == build.slots - 1), f"block {number} slot {index}: last {last}"
                assert bank == block.bank, f"block {number} slot {index}: bank {bank}"
                if first:
                    assert desc == block.desc, f"block {number}: descriptor {desc:x} != {block.desc:x}"
                if last:
                    assert short == block.short, f"block {number}: short {short}"

        # The idle output falls once work arrives and rises again when everything has drained
        assert self.dut.dec_idle.value == 1, "decimator not idle after the last slot"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2600, unit="ps").start())
    bench = Bench(dut, random.Random(seed))
    await bench.reset()
    return bench


@cocotb.test()
async def test_slot_order_and_sums(dut):
    """Random samples in three series, checked slot by slot against the level definition"""
    bench = await start(dut, 1)
    assert dut.dec_idle.value == 1, "decimator not idle after reset"
    blocks = [Block(bench.build, bench.rng) for _ in range(3)]
    await bench.run(blocks)
    bench.check(blocks)


@cocotb.test()
async def test_full_scale_samples(dut):
    """Samples at both ends of the raw range reach the top level without overflow"""
    bench = await start(dut, 2)
    blocks = [Block(bench.build, bench.rng, extreme=True) for _ in range(2)]
    blocks[1].samples = [-32768] * bench.build.block
    await bench.run(blocks)
    bench.check(blocks)


@cocotb.test()
async def test_short_block_pads(dut):
    """Pad marks of a short block are OR-ed into every level sample that covers them"""
    bench = await start(dut, 3)
    build = bench.build
    blocks = [
        Block(build, bench.rng, short_from=build.beats // 2 + 1),
        Block(build, bench.rng),
        Block(build, bench.rng, short_from=0),
    ]
    await bench.run(blocks)
    bench.check(blocks)


@cocotb.test()
async def test_no_bubble_between_series(dut):
    """With samples and descriptors always ready the slots of consecutive series are back to back"""
    bench = await start(dut, 4)
    bench.bundle_chance = 0.0
    blocks = [Block(bench.build, bench.rng) for _ in range(4)]
    await bench.run(blocks)
    bench.check(blocks)
    span = bench.issue_cycles[-1] - bench.issue_cycles[0] + 1
    want = len(blocks) * bench.build.slots
    dut._log.info(f"{want} slots in {span} clocks")
    assert span == want, f"{want} slots took {span} clocks"


@cocotb.test()
async def test_backpressure_and_credit(dut):
    """Slow samples and descriptors, a small clustering FIFO that drains slowly"""
    bench = await start(dut, 5)
    bench.fifo_depth = 6
    dut.clus_fifo_free.value = 6
    bench.bundle_chance = 0.9
    bench.drain_chance = 0.3
    bench.smp_gap = 0.3
    bench.ser_gap = 0.5
    blocks = [Block(bench.build, bench.rng) for _ in range(2)]
    await bench.run(blocks, timeout=200000)
    bench.check(blocks)
    assert bench.max_in_flight >= 2, "credit never let more than one slot fly"


@cocotb.test()
async def test_stalled_fifo(dut):
    """A full clustering FIFO stops the scheduler until it drains"""
    bench = await start(dut, 6)
    bench.fifo_depth = 8
    bench.bundle_chance = 1.0
    bench.drain_chance = 0.0
    blocks = [Block(bench.build, bench.rng)]
    cocotb.start_soon(bench.downstream())
    cocotb.start_soon(bench.drive_series(blocks))
    cocotb.start_soon(bench.drive_samples(blocks))
    await ClockCycles(dut.clk, 200)
    assert len(bench.slots) == bench.fifo_depth, f"{len(bench.slots)} slots issued into a FIFO of 8"
    assert dut.dec_idle.value == 0, "idle with a series in progress"
    bench.drain_chance = 1.0
    for _ in range(bench.build.slots * 4):
        await RisingEdge(dut.clk)
        if len(bench.slots) == bench.build.slots:
            break
    await ClockCycles(dut.clk, bench.latency + 4)
    bench.check(blocks)
