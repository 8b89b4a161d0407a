"""Short blocks on two active beams in white noise: seeds, write and read errors around them, and gaps."""

import cocotb

from mfb_ctx_mem import RESP_DECERR, RESP_SLVERR
from mfb_ctx_record import RECORD_BEATS
from mfb_reseed import (GAP_VERDICT, SEED_VERDICT, arm_read_error, arm_write_error, assert_quiet,
                        check_counters, check_series, series_run, short_block)

BEAMS = 2


def cut(block, beats, tlast, first=None):
    return short_block(block, beats, tlast, block.first if first is None else first)


def period_sets(run, period, order, skip=()):
    """Block sets of one period by beam, made in the order given, leaving out the (beam, trial) pairs in skip."""
    return {beam: [block for block in run.traffic.block_set(period, beam) if (beam, block.trial) not in skip]
            for beam in order}


def in_order(sets, order):
    return [block for beam in order for block in sets[beam]]


async def finish(run):
    await run.bench.drain_while_streaming()
    counters = await run.bench.finish()
    run.check_writebacks()
    assert_quiet(run.bench, counters)
    return counters


# Short seed blocks of several series, each set in a frame with whole blocks of the others

async def interleaved_short_seeds(dut, seed, first_order, cuts):
    run = await series_run(dut, seed, 3, BEAMS)
    orders = [first_order, [0, 1], [1, 0], [0, 1], [1, 0]]

    # Beam 1 trial 2 is cut by the next set's header, which comes from another beam
    blocks = []
    for period, order in enumerate(orders):
        sets = period_sets(run, period, order)
        for (at, beam, trial), (beats, tlast) in cuts.items():
            if at == period:
                cut(sets[beam][trial], beats, tlast)
        blocks += in_order(sets, order)
    run.send(blocks)

    counters = await finish(run)
    check_series(run, len(orders), {(0, 1): "SSCCC", (1, 0): "SSSCC", (1, 2): "SSCCC"},
                 {(0, 1): "10000", (1, 0): "11000", (1, 2): "10000"})
    check_counters(counters, CNT_SHORT=4, CNT_GAP=0, CNT_CTX_ABSENT=6)


@cocotb.test()
async def test_interleaved_short_seeds(dut):
    await interleaved_short_seeds(dut, 1401, [0, 1], {(0, 0, 1): (11, False), (0, 1, 0): (30, True),
                                                      (0, 1, 2): (47, False), (1, 1, 0): (5, False)})


@cocotb.test()
async def test_interleaved_short_seeds_with_empty_block(dut):
    await interleaved_short_seeds(dut, 1402, [1, 0], {(0, 0, 1): (52, True), (0, 1, 0): (8, False),
                                                      (0, 1, 2): (0, False), (1, 1, 0): (63, True)})


# Trial 1 of beam 0 arrives short for the first time while trials 0 and 2 run, and trial 1 of beam 1 restarts
# short by the first-block flag

async def second_series_seeds_short(dut, seed, first_cut, restart_cut):
    run = await series_run(dut, seed, 3, BEAMS)
    blocks = []
    for period in range(5):
        order = [period % 2, 1 - period % 2]
        sets = period_sets(run, period, order, skip={(0, 1)} if period < 2 else ())
        if period == 2:
            cut(sets[0][1], *first_cut, first=False)
            cut(sets[1][1], *restart_cut, first=True)
        blocks += in_order(sets, order)
    run.send(blocks)

    counters = await finish(run)
    check_series(run, 5, {(0, 1): "SSC", (1, 1): "SCSSC"}, {(0, 1): "100", (1, 1): "00100"})
    check_counters(counters, CNT_SHORT=2, CNT_GAP=0, CNT_CTX_ABSENT=6, CNT_MISSING=2)


@cocotb.test()
async def test_second_series_seeds_short_by_tlast(dut):
    await second_series_seeds_short(dut, 1411, (20, True), (44, False))


@cocotb.test()
async def test_second_series_seeds_short_by_header(dut):
    await second_series_seeds_short(dut, 1412, (44, False), (20, True))


# Error responses on the writeback of a short seed block of beam 1, while beam 0 runs whole

async def short_seed_write_error(dut, seed, whole, kept, verdict):
    run = await series_run(dut, seed, 2, BEAMS)
    series = run.number(1, 1)
    landed = {"new": RECORD_BEATS, "old": 0, "torn": RECORD_BEATS // 2}[kept]
    hook = arm_write_error(run.bench, series, whole, landed, RESP_DECERR)
    run.send(run.periods(0, whole))

    # The short block is cut by beam 0's header
    sets = period_sets(run, whole, [1, 0])
    cut(sets[1][1], 29, False, first=whole > 0)
    run.send(in_order(sets, [1, 0]))
    run.write_error(series, kept)
    run.send(run.periods(whole + 1, whole + 4, beams=[1, 0]))

    counters = await finish(run)
    assert not run.bench.env.ctx_mem.write_faults, "the write error was never given"
    assert hook is None or hook["writes"] > whole, "the short block's writeback never came"
    letters = ("S" + "C" * (whole - 1) if whole else "") + "S" + {SEED_VERDICT: "S", GAP_VERDICT: "G"}[verdict] + "CC"
    check_series(run, whole + 4, {(1, 1): letters}, {(1, 1): "0" * whole + "1000"})
    absent = 4 + int(whole == 0 or kept == "torn")
    check_counters(counters, CNT_SHORT=1, CNT_CTX_ERR=1, CNT_GAP=int(verdict == GAP_VERDICT), CNT_CTX_ABSENT=absent)


@cocotb.test()
async def test_decerr_on_first_block_leaves_no_record(dut):
    await short_seed_write_error(dut, 1421, 0, "old", SEED_VERDICT)


@cocotb.test()
async def test_decerr_keeps_the_old_record(dut):
    await short_seed_write_error(dut, 1422, 3, "old", GAP_VERDICT)


@cocotb.test()
async def test_decerr_keeps_the_new_record(dut):
    await short_seed_write_error(dut, 1423, 3, "new", SEED_VERDICT)


@cocotb.test()
async def test_decerr_tears_the_record(dut):
    await short_seed_write_error(dut, 1424, 3, "torn", SEED_VERDICT)


# A read error on the fetch after a short seed block makes its record absent for that block

async def read_error_after_short_seed(dut, seed, response, next_cut):
    run = await series_run(dut, seed, 2, BEAMS)
    series = run.number(1, 0)
    hook = arm_read_error(run.bench, series, 1, response)

    sets = period_sets(run, 0, [0, 1])
    cut(sets[1][0], 17, False)
    run.send(in_order(sets, [0, 1]))
    run.read_error(series)

    sets = period_sets(run, 1, [1, 0])
    if next_cut:
        cut(sets[1][0], *next_cut)
    run.send(in_order(sets, [1, 0]) + run.periods(2, 4))

    counters = await finish(run)
    assert hook["writes"] >= 1 and not run.bench.env.ctx_mem.read_faults, "the read error was never given"
    check_series(run, 4, {(1, 0): "SSSC" if next_cut else "SSCC"}, {(1, 0): "1100" if next_cut else "1000"})
    check_counters(counters, CNT_SHORT=1 + bool(next_cut), CNT_CTX_ERR=1, CNT_GAP=0, CNT_CTX_ABSENT=5)


@cocotb.test()
async def test_slverr_on_fetch_after_short_seed(dut):
    await read_error_after_short_seed(dut, 1431, RESP_SLVERR, None)


@cocotb.test()
async def test_decerr_on_fetch_after_short_seed_then_short_again(dut):
    await read_error_after_short_seed(dut, 1432, RESP_DECERR, (40, True))


# Short blocks that are not seeds: one at a gap of beam 1 and one continuous on beam 0

async def short_blocks_not_seeds(dut, seed, gap_cut, continuous_cut):
    run = await series_run(dut, seed, 2, BEAMS)
    blocks = []
    for period in range(7):
        order = [1, 0] if period % 2 else [0, 1]
        if period == 3:
            order = [0]
        sets = period_sets(run, period, order)
        if period == 4:
            cut(sets[1][0], *gap_cut, first=False)
        if period == 3:
            cut(sets[0][1], *continuous_cut, first=False)
        blocks += in_order(sets, order)
    run.send(blocks)

    counters = await finish(run)
    check_series(run, 7, {(0, 1): "SCCCGCC", (1, 0): "SCCGGC", (1, 1): "SCCGCC"}, {})
    check_counters(counters, CNT_SHORT=2, CNT_GAP=4, CNT_CTX_ABSENT=4)


@cocotb.test()
async def test_short_blocks_not_seeds_by_tlast(dut):
    await short_blocks_not_seeds(dut, 1441, (25, True), (60, True))


@cocotb.test()
async def test_short_blocks_not_seeds_by_header(dut):
    await short_blocks_not_seeds(dut, 1442, (60, False), (25, False))


@cocotb.test()
async def test_short_seed_by_first_flag_at_a_gap(dut):
    """A header at a gap with the first-block flag seeds, so its short block leaves the reseed bit."""
    run = await series_run(dut, 1451, 2, BEAMS)
    blocks = []
    for period in range(7):
        order = [1, 0] if period % 2 else [0, 1]
        if period == 3:
            order = [0]
        sets = period_sets(run, period, order)
        if period == 4:
            cut(sets[1][0], 33, False, first=True)
        blocks += in_order(sets, order)
    run.send(blocks)

    counters = await finish(run)
    check_series(run, 7, {(1, 0): "SCCSSC", (1, 1): "SCCGCC"}, {(1, 0): "000100"})
    check_counters(counters, CNT_SHORT=1, CNT_GAP=1, CNT_CTX_ABSENT=4)
