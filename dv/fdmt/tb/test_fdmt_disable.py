"""Disable and enable: a clean stop and restart, and a disable while the bank holds the output mid-set."""

import cocotb

from fdmt_env import CUT_DISABLE, FdmtBench
from fdmt_stimulus import Spectra
from mfb_fdmt_model import SLVERR

CTRL_ENABLE = 0x1
STATUS_IDLE = 0x1
STATUS_ENABLED = 0x8


@cocotb.test()
async def test_disable_reenable(dut):
    """One block period of traffic, a disable once the output has drained, spectra discarded while disabled, and
    an enable that restarts both beams mid-block. The first new block carries the first-block flag."""
    bench = FdmtBench(dut, seed=81)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 7, beams=2)
    first_run = build.block + build.trials + 8
    restart = 2 * build.block + 5
    count = restart + 2 * build.block + build.trials + 8
    spectra = Spectra(build, 81, count)
    bench.send_indices(0, first_run, spectra)
    await bench.drain()
    await bench.disable_and_idle()

    discarded = 5
    bench.send_indices(first_run, discarded, spectra)
    await bench.wait_until(bench.source.idle, 1_000_000, "the discarded input going in")
    await bench.cycles(16)
    status = await bench.read("STATUS")
    if status & (STATUS_IDLE | STATUS_ENABLED) != STATUS_IDLE:
        bench.error(f"STATUS reads {status:#x} while disabled")
    if await bench.read("CNT_DISCARD") != discarded * bench.beams:
        bench.error(f"CNT_DISCARD does not count the {discarded * bench.beams} spectra sent while disabled")

    await bench.control(CTRL_ENABLE)
    bench.send_indices(restart, count - restart, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    flagged = sorted((item.beam, item.block) for item in bench.model.sets if item.first)
    bench.figure(f"block sets sent {len(bench.observed_sets())}, sets with the first-block flag {flagged}")
    if not any(block * build.block >= restart for _, block in flagged):
        bench.miss("no first-block flag after the enable")
    bench.report("disable and enable")


@cocotb.test()
async def test_disable_bank_stalled(dut):
    """The bank stops taking beats in the middle of a block set and the enable is cleared. Idle stays low while the
    block in progress waits, the enable and idle-only writes are refused meanwhile, and once the bank takes the
    block idle rises with the rest of the set dropped and counted."""
    bench = FdmtBench(dut, seed=82)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 7, beams=2)
    count = 2 * build.block + build.trials + 8
    spectra = Spectra(build, 82, count)
    bench.send_indices(0, count, spectra)
    await bench.wait_until(bench.source.idle, 10_000_000, "the input going in")
    await bench.cycles(16)

    # stop the bank a few blocks into the next set
    set_beats = bench.trials * (build.out_beats + 1)
    target = bench.sink.beats + 3 * build.out_beats + 7
    await bench.wait_until(lambda: bench.sink.beats >= target, 2_000_000, "the output reaching the middle of a set")
    bench.sink.hold = True
    await bench.cycles(4)
    held_at = bench.sink.beats
    await bench.write("CTRL", 0)

    for _ in range(8):
        await bench.cycles(2500)
        if await bench.read("STATUS") & STATUS_IDLE:
            bench.error("STATUS.idle rose while the bank held the block in progress")
            break
    await bench.write("CTRL", CTRL_ENABLE, expect=SLVERR)
    await bench.write("FILL", 9, expect=SLVERR)

    bench.sink.hold = False
    for _ in range(200):
        await bench.cycles(64)
        if await bench.read("STATUS") & STATUS_IDLE:
            bench.model.idle_reached()
            break
    else:
        bench.error("STATUS.idle did not rise after the bank took the block in progress")
    await bench.cycles(64)
    bench.compare(cuts=(CUT_DISABLE,), unsent=(CUT_DISABLE,))
    await bench.check_counters()
    cut = [(item["beam"], item["index"], len(item["blocks"])) for item in bench.observed_sets()
           if len(item["blocks"]) < bench.trials]
    bench.figure(f"output held after {held_at} beats ({set_beats} beats a set), sets sent "
                 f"{len(bench.observed_sets())}, cut {cut}, "
                 f"CNT_DROP_DISABLE {bench.model.counters['CNT_DROP_DISABLE']}")
    if len(cut) != 1:
        bench.miss(f"{len(cut)} sets cut by the disable, expected one")
    bench.report("disable with the bank stalled")


@cocotb.test()
async def test_set_count_and_disable_cut_point(dut):
    """CNT_SETS counts a set once its last sample is in the output buffer. The bank stops just before set 0's
    third-last beat and the count stays at zero, then it takes that beat and stops again, and the count reads one
    while the set's last two beats wait. In set 1 the bank stops just before the third-last beat of block 3 and the
    enable is cleared. Block 4 has not begun, so the set ends after block 3 and the rest of it is counted once."""
    bench = FdmtBench(dut, seed=83)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 7, beams=1)
    count = 2 * build.block + build.trials + 8
    spectra = Spectra(build, 83, count)
    beats = build.out_beats + 1
    set_beats = bench.trials * beats

    bench.sink.hold_at = set_beats - 3
    bench.send_indices(0, count, spectra)
    await bench.wait_until(lambda: bench.sink.hold, 2_000_000, "the output reaching the end of set 0")
    await bench.cycles(64)
    before = await bench.read("CNT_SETS")
    bench.sink.hold_at = set_beats - 2
    bench.sink.hold = False
    await bench.wait_until(lambda: bench.sink.hold, 1_000, "the bank taking set 0's third-last beat")
    await bench.cycles(16)
    waiting = await bench.read("CNT_SETS")
    if before != 0:
        bench.error(f"CNT_SETS reads {before} before set 0's last sample can enter the output buffer")
    if waiting != 1:
        bench.error(f"CNT_SETS reads {waiting} while set 0's last two beats wait, expected 1")

    bench.sink.hold_at = set_beats + 3 * beats + beats - 3
    bench.sink.hold = False
    await bench.wait_until(lambda: bench.sink.hold, 2_000_000, "the output reaching block 3 of set 1")
    await bench.control(0)
    await bench.cycles(16)
    bench.sink.hold_at = None
    bench.sink.hold = False
    for _ in range(200):
        await bench.cycles(64)
        if await bench.read("STATUS") & STATUS_IDLE:
            bench.model.idle_reached()
            break
    else:
        bench.error("STATUS.idle did not rise after the bank took the block in progress")
    bench.compare(cuts=(CUT_DISABLE,), unsent=(CUT_DISABLE,))
    await bench.check_counters()
    sent = [(item["beam"], item["index"] // build.block, len(item["blocks"])) for item in bench.observed_sets()]
    bench.figure(f"CNT_SETS {before} before set 0's third-last beat and {waiting} while its last two wait, "
                 f"block sets sent (beam, block, trials) {sent}, "
                 f"CNT_DROP_DISABLE {bench.model.counters['CNT_DROP_DISABLE']}")
    if sent != [(0, 0, bench.trials), (0, 1, 4)]:
        bench.miss(f"sets sent {sent}, the rule gives set 0 whole and set 1 cut after block 3")
    bench.report("set count and disable cut point")
