"""FDMT output framing against the bank's input stream format of the interface specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer, with_timeout

WATCHDOG_NS = 2_000_000

# Build sizes: beams, trials and block length
BUILDS = {"small": dict(beams=2, trials=16, block=256), "large": dict(beams=8, trials=1024, block=1024)}


def build_of(dut):
    return BUILDS["large" if len(dut.sum_beam) == 3 else "small"]


def header_tuser(beam, trial, restart):
    return 1 | beam << 1 | trial << 4 | restart << 14


def expected_beats(block):
    """Beats of one block: the header, then four samples a beat, tlast on the last."""
    beats = [(block["index"], header_tuser(block["beam"], block["trial"], block["restart"]), 0)]
    samples = block["samples"]
    for first in range(0, len(samples), 4):
        word = 0
        for lane, sample in enumerate(samples[first:first + 4]):
            word |= (sample & 0xFFFF) << (16 * lane)
        beats.append((word, 0, int(first + 4 >= len(samples))))
    return beats


class OutBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = build_of(dut)
        self.block = self.build["block"]
        self.beats = []
        self.taken = 0
        self.refused_at_full_rate = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        self.idle_inputs()
        dut.m_axis_tready.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.sum_valid.value = 0
        dut.sum_sample.value = 0
        dut.sum_first.value = 0
        dut.sum_last.value = 0
        dut.sum_beam.value = 0
        dut.sum_trial.value = 0
        dut.sum_index.value = 0
        dut.sum_restart.value = 0

    def make_block(self, number):
        rng = self.rng
        return dict(
            index=(number + rng.randrange(4)) * self.block,
            beam=rng.randrange(self.build["beams"]),
            trial=rng.randrange(self.build["trials"]),
            restart=int(rng.random() < 0.2),
            samples=[rng.getrandbits(16) for _ in range(self.block)],
        )

    async def send(self, blocks, valid_chance=1.0):
        """Offer each block's samples in order, holding a sample until it is taken."""
        dut = self.dut
        for block in blocks:
            for position, sample in enumerate(block["samples"]):
                offered = False
                while True:
                    await FallingEdge(dut.clk)
                    # An offered sample is held until it is taken
                    if not offered and self.rng.random() >= valid_chance:
                        dut.sum_valid.value = 0
                        continue
                    dut.sum_valid.value = 1
                    dut.sum_sample.value = sample
                    dut.sum_first.value = int(position == 0)
                    dut.sum_last.value = int(position == len(block["samples"]) - 1)
                    dut.sum_beam.value = block["beam"]
                    dut.sum_trial.value = block["trial"]
                    dut.sum_index.value = block["index"]
                    dut.sum_restart.value = block["restart"]
                    offered = True
                    if int(dut.sum_ready.value):
                        self.taken += 1
                        break
                    self.refused_at_full_rate += int(valid_chance == 1.0)
        await FallingEdge(dut.clk)
        self.idle_inputs()

    async def receive(self, ready_chance=1.0):
        """Decide the ready at the falling edge before the rising edge that transfers a beat."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < ready_chance)
            dut.m_axis_tready.value = ready
            if ready and int(dut.m_axis_tvalid.value):
                self.beats.append((int(dut.m_axis_tdata.value), int(dut.m_axis_tuser.value),
                                   int(dut.m_axis_tlast.value)))

    async def drain(self, count):
        for _ in range(20 * count + 100):
            if len(self.beats) >= count:
                break
            await FallingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 10)


def compare(bench, blocks):
    expected = [beat for block in blocks for beat in expected_beats(block)]
    assert len(bench.beats) == len(expected), f"{len(bench.beats)} beats, expected {len(expected)}"
    for number, (got, want) in enumerate(zip(bench.beats, expected)):
        assert got == want, (f"beat {number}: tdata 0x{got[0]:016x} tuser 0x{got[1]:04x} tlast {got[2]}, "
                             f"expected 0x{want[0]:016x} 0x{want[1]:04x} {want[2]}")
    assert int(bench.dut.out_idle.value), "not idle after the last beat was taken"


@cocotb.test()
async def test_full_rate(dut):
    """One sample a clock with the bank always ready: no sample is refused."""
    bench = OutBench(dut, seed=1)
    await bench.start()
    await FallingEdge(dut.clk)
    receiver = cocotb.start_soon(bench.receive())
    blocks = [bench.make_block(number) for number in range(6)]
    # The first clock after reset refuses a sample, so offering starts a clock later
    await FallingEdge(dut.clk)
    start = cocotb.utils.get_sim_time("ns")
    await with_timeout(bench.send(blocks), WATCHDOG_NS, "ns")
    clocks = int((cocotb.utils.get_sim_time("ns") - start) / 10)
    await bench.drain(sum(len(expected_beats(block)) for block in blocks))
    receiver.cancel()
    compare(bench, blocks)
    samples = len(blocks) * bench.block
    dut._log.info("%d samples in %d clocks, %d refused", samples, clocks, bench.refused_at_full_rate)
    assert bench.refused_at_full_rate == 0, f"{bench.refused_at_full_rate} samples refused at full rate"


@cocotb.test()
async def test_backpressure(dut):
    """Random gaps from the sum unit and random backpressure from the bank keep every beat in order."""
    bench = OutBench(dut, seed=2)
    await bench.start()
    for ready_chance, valid_chance in ((0.3, 1.0), (0.9, 0.5), (0.05, 0.9), (0.6, 0.6)):
        bench.beats = []
        receiver = cocotb.start_soon(bench.receive(ready_chance))
        blocks = [bench.make_block(number) for number in range(3)]
        await with_timeout(bench.send(blocks, valid_chance), 20 * WATCHDOG_NS, "ns")
        await bench.drain(sum(len(expected_beats(block)) for block in blocks))
        receiver.cancel()
        compare(bench, blocks)
        dut._log.info("ready %.2f, valid %.2f: %d beats in order", ready_chance, valid_chance,
                      len(bench.beats))


@cocotb.test()
async def test_stalled_bank(dut):
    """A bank that takes nothing fills the buffer, stops the sum unit and holds idle low."""
    bench = OutBench(dut, seed=3)
    await bench.start()
    blocks = [bench.make_block(0)]
    sender = cocotb.start_soon(bench.send(blocks))
    await ClockCycles(dut.clk, 50)
    await FallingEdge(dut.clk)
    assert int(dut.m_axis_tvalid.value), "no beat offered"
    assert not int(dut.sum_ready.value), "samples still taken with the bank stalled"
    assert not int(dut.out_idle.value), "idle with beats waiting"
    held = int(dut.m_axis_tdata.value)
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    assert int(dut.m_axis_tdata.value) == held, "offered beat changed while stalled"
    receiver = cocotb.start_soon(bench.receive())
    await sender
    await bench.drain(len(expected_beats(blocks[0])))
    receiver.cancel()
    compare(bench, blocks)


@cocotb.test()
async def test_reset_in_mid_block(dut):
    """Reset with beats buffered and a block open, then a sample offered in the first clock after it."""
    bench = OutBench(dut, seed=4)
    await bench.start()
    sender = cocotb.start_soon(bench.send([bench.make_block(0)]))
    await ClockCycles(dut.clk, bench.block // 3)
    sender.cancel()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.idle_inputs()
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert not int(dut.m_axis_tvalid.value) and not int(dut.sum_ready.value), "active during reset"
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.out_idle.value), "not idle after reset"
    assert not int(dut.sum_ready.value), "sample taken in the first clock after reset"

    # The first clock after reset takes nothing, the next one does
    blocks = [bench.make_block(1)]
    bench.beats = []
    bench.taken = 0
    receiver = cocotb.start_soon(bench.receive())
    await bench.send(blocks)
    await bench.drain(len(expected_beats(blocks[0])))
    receiver.cancel()
    compare(bench, blocks)
