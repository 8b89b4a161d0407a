"""Error responses on the memory port and an input overflow, on the small build."""

import cocotb

from fdmt_env import BASE, CUT_READ_ERROR, RESP_SLVERR, FdmtBench
from fdmt_stimulus import Spectra
from mfb_fdmt_model import ROWS_CAP, spectrum_beats

STATUS_WERR = 0x20
STATUS_RERR = 0x40
IRQ_WERR = 0x2
IRQ_RERR = 0x4
IRQ_OVERFLOW = 0x10


def row_address(build, beam, row, sample):
    rows = ROWS_CAP[build.name][build.levels]
    return BASE + (beam * rows + row) * 2 * build.ring + (sample % build.ring) * 2


@cocotb.test()
async def test_write_error(dut):
    """One beat write of beam 1's tile 264 to 271 answers SLVERR. That tile meets the spans of blocks 0 and 1, so
    both are dropped for beam 1 and counted, while beam 0 and beam 1's block 2 are sent and equal the model."""
    bench = FdmtBench(dut, seed=91)
    build = await bench.start()
    await bench.configure(top=4 * build.channels + 1, beams=2)
    beam, row, tile = 1, 3, 33
    target = row_address(build, beam, row, 8 * tile)
    fired = []

    def write_error(ordinal, address, strobe):
        if address == target:
            fired.append((ordinal, strobe))
            return RESP_SLVERR
        return 0

    bench.memory.write_error = write_error
    bench.model.write_error(beam, tile)
    count = 3 * build.block + build.trials + 8
    spectra = Spectra(build, 91, count)
    bench.send_indices(0, count, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()

    if len(fired) != 1:
        bench.error(f"the tile's write was seen {len(fired)} times, expected once")
    if not await bench.read("STATUS") & STATUS_WERR or not await bench.read("IRQ_STATUS") & IRQ_WERR:
        bench.error("the write error did not set STATUS[5] and IRQ_STATUS.werr")
    sent = sorted((item["beam"], item["index"] // build.block) for item in bench.observed_sets())
    bench.figure(f"write error on beam {beam} row {row} tile {8 * tile} to {8 * tile + 7}, block sets sent {sent}, "
                 f"CNT_DROP_ERROR {bench.model.counters['CNT_DROP_ERROR']}")
    if (beam, 2) not in sent:
        bench.miss("beam 1's block 2, after the lost tile, was not sent")
    bench.report("write error")


@cocotb.test()
async def test_read_error(dut):
    """The twentieth read burst of beam 1 answers SLVERR on its last beat. The rest of that block set is dropped
    and counted, every block sent before it and every later set equals the model."""
    bench = FdmtBench(dut, seed=92)
    build = await bench.start()
    await bench.configure(top=4 * build.channels + 1, beams=2)
    first = row_address(build, 1, 0, 0)
    last = row_address(build, 2, 0, 0)
    seen = []

    def read_error(ordinal, address, beats):
        if first <= address < last:
            seen.append(address)
            if len(seen) == 20:
                return RESP_SLVERR
        return 0

    bench.memory.read_error = read_error
    count = 3 * build.block + build.trials + 8
    spectra = Spectra(build, 92, count)
    bench.send_indices(0, count, spectra)
    await bench.drain()
    bench.compare(cuts=(CUT_READ_ERROR,), unsent=(CUT_READ_ERROR,))
    await bench.check_counters()
    if len(seen) < 20:
        bench.error(f"only {len(seen)} read bursts of beam 1, the error was never sent")
    if not await bench.read("STATUS") & STATUS_RERR or not await bench.read("IRQ_STATUS") & IRQ_RERR:
        bench.error("the read error did not set STATUS[6] and IRQ_STATUS.rerr")
    short = [(item["beam"], item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()
             if len(item["blocks"]) < bench.trials]
    bench.figure(f"read bursts of beam 1: {len(seen)}, sets sent {len(bench.observed_sets())}, short {short}, "
                 f"CNT_DROP_ERROR {bench.model.counters['CNT_DROP_ERROR']}")
    bench.report("read error")


def send_overflowed(bench, beam, index, values):
    """A spectrum whose header finds the input FIFO full: the model drops it whole."""
    beats = spectrum_beats(beam, index, values)
    bench.source.queue.extend(beats)
    bench.model.overflow(beam, index)
    for beat in beats[1:]:
        bench.model.beat(*beat)
    bench.beats_queued += len(beats)


@cocotb.test()
async def test_input_overflow(dut):
    """Indices 100 to 102 of both beams back to back, while the FIFO still holds index 100. Its three places take
    index 100 of both beams and index 101 of beam 0, so beam 0's 102 and beam 1's 101 and 102 are dropped and
    counted. Both beams restart at 103, block 0 is dropped, and blocks 1 and 2 carry on with the first-block flag
    on block 1."""
    bench = FdmtBench(dut, seed=93)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 7, beams=2)
    count = 3 * build.block + build.trials + 8
    spectra = Spectra(build, 93, count)
    burst = 100
    bench.send_indices(0, burst, spectra)
    for beam in range(bench.beams):
        bench.send(beam, burst, spectra(beam, burst))
    bench.send(0, burst + 1, spectra(0, burst + 1))
    send_overflowed(bench, 1, burst + 1, spectra(1, burst + 1))
    for beam in range(bench.beams):
        send_overflowed(bench, beam, burst + 2, spectra(beam, burst + 2))
    bench.idle_clocks(3 * bench.interval())
    bench.send_indices(burst + 3, count - burst - 3, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    if not await bench.read("IRQ_STATUS") & IRQ_OVERFLOW:
        bench.error("the overflow did not set IRQ_STATUS.overflow")
    counters = bench.model.counters
    bench.figure(f"CNT_OVERFLOW {counters['CNT_OVERFLOW']}, CNT_RESTART {counters['CNT_RESTART']}, "
                 f"CNT_DROP_RESTART {counters['CNT_DROP_RESTART']}, block sets sent {len(bench.observed_sets())}")
    bench.report("input overflow")
