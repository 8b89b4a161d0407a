"""Gaps and restarts: partial tiles at a gap, the restart flag and a restart to a lower index, on the small build."""

import cocotb

from fdmt_env import BASE, FdmtBench
from fdmt_stimulus import Spectra
from mfb_fdmt_model import CUT_RESTART
from test_fdmt_mutants import RestartCount


async def two_runs(dut, seed, first_count, second_first, second_count, restart_at=(), drain_between=False,
                   beams=1):
    bench = FdmtBench(dut, seed=seed)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=beams)
    spectra = Spectra(build, seed, second_first + second_count + 8)
    bench.send_indices(0, first_count, spectra)
    if drain_between:
        await bench.drain()
    bench.send_indices(second_first, second_count, spectra, restart_at=restart_at)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    counters = bench.model.counters
    bench.figure(f"block sets sent {len(bench.observed_sets())}, CNT_RESTART {counters['CNT_RESTART']}, "
                 f"CNT_GAP {counters['CNT_GAP']}, CNT_DROP_RESTART {counters['CNT_DROP_RESTART']}")
    return bench


@cocotb.test()
async def test_gap_leaves_partial_tile(dut):
    """Spectrum T + A - 1, the one after block 0's span, is lost and the stream resumes 29 indices on. Block 0's last
    tile holds 7 of 8 spectra, so only the flush at the restart makes it ready, and the gap is not a multiple of 8,
    so the next run starts in the middle of a tile."""
    build_block, trials = 256, 16
    last = build_block + trials - 2
    bench = await two_runs(dut, 21, last + 1, last + 30, 3 * build_block)
    if not any(item.block == 0 for item in bench.model.sets):
        bench.miss("the model sends no block 0")
    if bench.model.counters["CNT_GAP"] != 1:
        bench.miss("the gap was not counted once")
    bench.report("gap with a partial tile")


@cocotb.test()
async def test_restart_flag(dut):
    """The restart flag on a spectrum whose index follows on: the straddling blocks are dropped and the first block
    after it carries the first-block flag."""
    block = 256
    bench = await two_runs(dut, 22, block + 100, block + 100, 3 * block, restart_at={(0, block + 100)})
    if not any(item.first and item.block > 0 for item in bench.model.sets):
        bench.miss("no first-block flag after the restart")
    bench.report("restart flag")


@cocotb.test()
async def test_restart_to_lower_index(dut):
    """After the output has drained, the stream restarts at a lower index, so every open set of the beam is dropped
    and the new rows reuse the old ring positions."""
    block = 256
    bench = await two_runs(dut, 23, 2 * block + 40, 100, 3 * block, drain_between=True)
    bench.report("restart to a lower index")


@cocotb.test()
async def test_input_overflow(dut):
    """Four spectra of one beam back to back, where the input FIFO holds three (FDMT_BEAMS + 1), so the fourth is
    lost whole and the beam restarts at the next one. Stage 1 reads a channel a clock, so the first spectrum cannot
    have left the FIFO 27 clocks after its header."""
    bench = FdmtBench(dut, seed=24)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    spectra = Spectra(build, 24, 4 * build.block)
    burst = build.block + 44
    bench.send_indices(0, burst, spectra)
    bench.idle_clocks(2 * bench.interval())
    slots = build.beams + 1
    for index in range(burst, burst + slots + 1):
        bench.send(0, index, spectra(0, index), overflow=index == burst + slots)
    bench.idle_clocks(4 * bench.interval())
    bench.send_indices(burst + slots + 1, 3 * build.block, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    counters = bench.model.counters
    bench.figure(f"block sets sent {len(bench.observed_sets())}, CNT_OVERFLOW {counters['CNT_OVERFLOW']}, "
                 f"CNT_RESTART {counters['CNT_RESTART']}, CNT_DROP_RESTART {counters['CNT_DROP_RESTART']}")
    if counters["CNT_OVERFLOW"] != 1:
        bench.miss("the model does not count one overflow")
    bench.report("input overflow")


@cocotb.test()
async def test_restarts_to_lower_indices_behind_a_write(dut):
    """After block sets 0 and 1 of beam 0 have gone out, the write responses are held and the beam restarts at
    indices 0 to 7, each with the restart flag, so eight restart markers wait behind the flushed tile. The new run's
    first block is block 1, which may only go out once its own spectra are written, as the model gives."""
    bench = FdmtBench(dut, seed=25, max_cycles=1_000_000)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    count = RestartCount(dut)
    bench.ticker.add(count.step)
    restarts = 8
    old_end = 2 * build.block + 2 * build.trials + 57
    new_end = 3 * build.block + build.trials + 16
    spectra = Spectra(build, 25, old_end + 8)
    # The new run's spectra differ from the old run's at every index, so a block made from old rows shows
    fresh = Spectra(build, 26, new_end + 8)

    bench.send_indices(0, old_end, spectra)
    await bench.drain()
    bench.memory.hold_b = True
    for index in range(restarts):
        bench.send(0, index, fresh(0, index), restart=True)
        bench.idle_clocks(bench.interval())
    await bench.wait_until(bench.source.idle, 100_000, "the input queue emptying")
    await bench.cycles(4 * bench.interval())
    held = count.pending
    released = bench.cycle
    bench.memory.hold_b = False

    bench.send_indices(restarts, new_end - restarts, fresh)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    sent = [(item["beam"], item["index"] // build.block, item["blocks"][0][0]) for item in bench.observed_sets()]
    bench.figure(f"restarts pending while the responses were held {held}, released at clock {released}, block "
                 f"sets sent (beam, block, clock) {sent}")
    if held != restarts:
        bench.miss(f"{held} restarts pending under the hold, expected {restarts}")
    bench.report("restarts to lower indices behind a write")


@cocotb.test()
async def test_kept_block_ends_in_a_shared_beat(dut):
    """One beam of 4 trials takes spectra 1,280 to 1,794 and then 1,795 with the restart flag. Block 6 ends at
    1,794, slot 2 of the tile 1,792 to 1,799, so the restart keeps it, and its fetches may read the beat whose slots
    3 to 7 the new run writes. Block 7 straddles the restart and is dropped."""
    bench = FdmtBench(dut, seed=33)
    build = await bench.start()
    trials = 4
    await bench.configure(top=5 * build.channels + 3, beams=1, trials=trials)
    first = 5 * build.block
    last = 7 * build.block + trials - 2
    end = last + 41
    spectra = Spectra(build, 33, end + 8)
    bench.send_indices(first, end - first, spectra, restart_at={(0, last + 1)})
    await bench.drain()
    bench.compare()
    await bench.check_counters()

    # reads of the beat that holds the last spectrum of block 6
    ring_bytes = 2 * build.ring
    shared = (last // 8 * 8) % build.ring * 2
    reads = [(cycle, address) for cycle, address, beats, _ in bench.memory.reads
             if (address - BASE) % ring_bytes <= shared < (address - BASE) % ring_bytes + beats * 16]
    sent = [(item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()]
    drops = bench.model.counters["CNT_DROP_RESTART"]
    bench.figure(f"block sets sent (block, trials) {sent}, CNT_DROP_RESTART {drops}, {len(reads)} read bursts "
                 f"through the shared beat")
    if sent != [(5, trials), (6, trials)] or drops != 1:
        bench.miss(f"sets sent {sent} with {drops} restart drops, the rule gives sets 5 and 6 whole and block 7 "
                   f"dropped")
    if not reads:
        bench.miss("no fetch read the beat shared by the two runs")
    bench.report("kept block ends in a shared beat")


def set_beats(build, trials):
    return trials * (build.out_beats + 1)


@cocotb.test()
async def test_two_restarts_before_the_drain(dut):
    """The bank holds its input from the start. Beam 0 sends 0 to 611, so set 0 waits after its first header, set 1
    is complete and block 2 is open. A gap to 700 keeps set 1 for later and drops block 2. The run from 700 to
    1,299 completes sets 3 and 4 and opens block 5, and a gap to 1,400 comes before set 1 has started. That restart
    finds the leftovers undrained, so set 0 is cut after its first block and sets 1 to 5 are all dropped and
    counted. Block 6 is the new run's first block."""
    bench = FdmtBench(dut, seed=27, max_cycles=3_000_000)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    runs = ((0, 612), (700, 600), (1400, 7 * build.block + build.trials + 8 - 1400))
    spectra = Spectra(build, 27, runs[-1][0] + runs[-1][1] + 8)
    bench.sink.hold = True
    for number, (first, count) in enumerate(runs):
        if number:
            await bench.wait_until(bench.source.idle, 3_000_000, "the run going in")
            await bench.cycles(4 * bench.interval())
            bench.model.restart_context(0, bench.begun_sets(0), undrained=number == 2)
        bench.send_indices(first, count, spectra)
    await bench.wait_until(bench.source.idle, 3_000_000, "the last run going in")
    await bench.cycles(4 * bench.interval())
    bench.sink.hold = False
    await bench.drain()
    bench.compare(cuts=(CUT_RESTART,))
    await bench.check_counters()
    sent = [(item["beam"], item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()]
    bench.figure(f"block sets sent (beam, block, trials) {sent}, "
                 f"CNT_DROP_RESTART {bench.model.counters['CNT_DROP_RESTART']}")
    if sent != [(0, 0, 1), (0, 6, bench.trials)]:
        bench.miss(f"sets sent {sent}, the rule gives set 0 cut after one block and then set 6 whole")
    bench.report("two restarts before the drain")


@cocotb.test()
async def test_lower_restart_cut_point(dut):
    """A restart to a lower index while set 3 of beam 0 is being sent. The bank stops once it has taken block 5 up to
    its third-last beat, so the output holds the block's last two beats and block 6 has begun. The restart cuts the
    set after block 6, and the open block 4 is dropped."""
    bench = FdmtBench(dut, seed=28, max_cycles=3_000_000)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    old_end = 4 * build.block + build.trials + 24
    spectra = Spectra(build, 28, old_end + 8)
    fresh = Spectra(build, 29, 3 * build.block + build.trials + 8)
    beats = build.out_beats + 1
    bench.sink.hold_at = set_beats(build, bench.trials) * 3 + 5 * beats + beats - 2
    bench.send_indices(0, old_end, spectra)
    await bench.wait_until(lambda: bench.sink.hold, 3_000_000, "the output reaching block 5 of set 3")
    await bench.wait_until(bench.source.idle, 3_000_000, "the first run going in")
    await bench.cycles(4 * bench.interval())

    bench.model.restart_context(0, bench.begun_sets(0))
    bench.send_indices(100, 3 * build.block + build.trials + 8 - 100, fresh, restart_at={(0, 100)})
    await bench.wait_until(bench.source.idle, 3_000_000, "the new run going in")
    bench.sink.hold_at = None
    bench.sink.hold = False
    await bench.drain()
    bench.compare(cuts=(CUT_RESTART,))
    await bench.check_counters()
    sent = [(item["beam"], item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()]
    bench.figure(f"block sets sent (beam, block, trials) {sent}, "
                 f"CNT_DROP_RESTART {bench.model.counters['CNT_DROP_RESTART']}")
    cut = [trials for _, block, trials in sent if block == 3]
    if cut != [7]:
        bench.miss(f"set 3 sent with {cut} trials, the rule gives 7 (blocks 0 to 6)")
    bench.report("lower restart cut point")


@cocotb.test()
async def test_second_restart_while_drops_are_counted(dut):
    """The bank holds its input from the start, so beam 0 opens seven block sets (blocks 0 to 6, up to index 1,635)
    and the first one waits after its first header. The beam restarts at index 0 with the flag, which drops every
    open set, and again at index 1 with the flag on the very next spectrum, while the first restart's drops are
    still being counted. Every open set of both runs must end in CNT_DROP_RESTART."""
    bench = FdmtBench(dut, seed=26, max_cycles=3_000_000)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    old_end = 6 * build.block + 100
    new_end = 3 * build.block + build.trials + 8
    spectra = Spectra(build, 26, old_end + 8)
    fresh = Spectra(build, 27, new_end + 8)
    bench.sink.hold = True
    bench.send_indices(0, old_end, spectra)
    await bench.wait_until(bench.source.idle, 3_000_000, "the first run going in")
    await bench.cycles(4 * bench.interval())

    bench.model.restart_context(0, bench.begun_sets(0))
    bench.send(0, 0, fresh(0, 0), restart=True)
    bench.send(0, 1, fresh(0, 1), restart=True)
    bench.idle_clocks(bench.interval())
    bench.send_indices(2, new_end - 2, fresh)
    await bench.wait_until(bench.source.idle, 3_000_000, "the new run going in")
    bench.sink.hold = False
    await bench.drain()
    bench.compare(cuts=(CUT_RESTART,))
    await bench.check_counters()
    sent = [(item["beam"], item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()]
    bench.figure(f"block sets sent (beam, block, trials) {sent}, "
                 f"CNT_DROP_RESTART {bench.model.counters['CNT_DROP_RESTART']}")
    bench.report("second restart while drops are counted")


@cocotb.test()
async def test_three_lower_restarts_at_one_index(dut):
    """As above, but the beam restarts at index 0 three times, the first two on consecutive spectra and the third an
    interval later, which the input FIFO has room for. Each of the later two restarts is to a lower index and drops
    block 0 of the run before it, which its one spectrum opened, so CNT_DROP_RESTART adds one for each on top of the
    first restart's seven."""
    bench = FdmtBench(dut, seed=30, max_cycles=3_000_000)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    old_end = 6 * build.block + 100
    new_end = 3 * build.block + build.trials + 8
    spectra = Spectra(build, 30, old_end + 8)
    fresh = Spectra(build, 31, new_end + 8)
    bench.sink.hold = True
    bench.send_indices(0, old_end, spectra)
    await bench.wait_until(bench.source.idle, 3_000_000, "the first run going in")
    await bench.cycles(4 * bench.interval())

    bench.model.restart_context(0, bench.begun_sets(0))
    for _ in range(2):
        bench.send(0, 0, fresh(0, 0), restart=True)
    bench.idle_clocks(bench.interval())
    bench.send(0, 0, fresh(0, 0), restart=True)
    bench.idle_clocks(bench.interval())
    bench.send_indices(1, new_end - 1, fresh)
    await bench.wait_until(bench.source.idle, 3_000_000, "the new run going in")
    bench.sink.hold = False
    await bench.drain()
    bench.compare(cuts=(CUT_RESTART,))
    await bench.check_counters()
    drops = bench.model.counters["CNT_DROP_RESTART"]
    sent = [(item["beam"], item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()]
    bench.figure(f"block sets sent (beam, block, trials) {sent}, CNT_DROP_RESTART {drops}")
    if drops != 9:
        bench.miss(f"the model counts {drops} restart drops, the rule gives 9 (set 0 cut, sets 1 to 6, and block 0 "
                   f"of each one-spectrum run)")
    bench.report("three lower restarts in a row")


@cocotb.test()
async def test_restart_flag_after_a_restart_that_finds_leftovers(dut):
    """The case of two restarts before the drain, with the restart flag on the spectrum after 1,400 as well. The
    restart at 1,400 drops everything and keeps nothing, so the flag at 1,401 finds no leftovers and no open block,
    and drops nothing more. CNT_DROP_RESTART stays at 6 and block 6 still goes out whole."""
    bench = FdmtBench(dut, seed=32, max_cycles=3_000_000)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    last = 7 * build.block + build.trials + 8
    spectra = Spectra(build, 32, last + 8)
    bench.sink.hold = True
    for number, (first, count) in enumerate(((0, 612), (700, 600), (1400, last - 1400))):
        if number:
            await bench.wait_until(bench.source.idle, 3_000_000, "the run going in")
            await bench.cycles(4 * bench.interval())
            bench.model.restart_context(0, bench.begun_sets(0), undrained=number == 2)
        bench.send_indices(first, count, spectra, restart_at={(0, 1401)})
    await bench.wait_until(bench.source.idle, 3_000_000, "the last run going in")
    await bench.cycles(4 * bench.interval())
    bench.sink.hold = False
    await bench.drain()
    bench.compare(cuts=(CUT_RESTART,))
    await bench.check_counters()
    drops = bench.model.counters["CNT_DROP_RESTART"]
    sent = [(item["beam"], item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()]
    bench.figure(f"block sets sent (beam, block, trials) {sent}, CNT_DROP_RESTART {drops}")
    if sent != [(0, 0, 1), (0, 6, bench.trials)] or drops != 6:
        bench.miss(f"sets sent {sent} with {drops} restart drops, the rule gives set 0 cut after one block, then set "
                   f"6 whole, and 6 drops")
    bench.report("restart flag after a restart that finds leftovers")


@cocotb.test()
async def test_third_restart_during_the_drain(dut):
    """As in the case of two restarts before the drain, with the second gap going to 2,000 and a third restart, by
    the flag, on the beam's next spectrum while the second one's drops are still being counted. Blocks 6 and 7 never
    opened, and the third restart finds no leftovers, so CNT_DROP_RESTART stays at the second restart's 6."""
    bench = FdmtBench(dut, seed=30, max_cycles=3_000_000)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    last = 9 * build.block + build.trials + 8
    spectra = Spectra(build, 30, last + 8)
    bench.sink.hold = True
    bench.send_indices(0, 612, spectra)
    for first, count in ((700, 600), (2000, 1)):
        await bench.wait_until(bench.source.idle, 3_000_000, "the run going in")
        await bench.cycles(4 * bench.interval())
        bench.model.restart_context(0, bench.begun_sets(0), undrained=first == 2000)
        bench.send_indices(first, count, spectra, interval=build.data_beats + 1 if first == 2000 else None)
    bench.send_indices(2001, last - 2001, spectra, restart_at={(0, 2001)})
    await bench.wait_until(bench.source.idle, 3_000_000, "the last run going in")
    await bench.cycles(4 * bench.interval())
    bench.sink.hold = False
    await bench.drain()
    bench.compare(cuts=(CUT_RESTART,))
    await bench.check_counters()
    sent = [(item["beam"], item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()]
    bench.figure(f"block sets sent (beam, block, trials) {sent}, "
                 f"CNT_DROP_RESTART {bench.model.counters['CNT_DROP_RESTART']}")
    bench.report("third restart during the drain")
