"""Large build: short seed blocks on two beams over four block periods of white noise."""

import cocotb

from mfb_reseed import assert_quiet, check_counters, check_series, series_run, short_block


@cocotb.test()
async def test_large_short_seeds_on_two_beams(dut):
    """Beam 1 trial 1 seeds short, cut by beam 0's header, and beam 0 trial 0 restarts short a period later."""
    run = await series_run(dut, 1501, 2, beams=2)
    assert run.bench.build.name == "large", f"this test needs the large build, the block reports {run.bench.build.name}"
    traffic = run.traffic

    blocks = []
    for period, order in enumerate([[1, 0], [0, 1], [1, 0], [0, 1]]):
        sets = {beam: traffic.block_set(period, beam) for beam in order}
        if period == 0:
            short_block(sets[1][1], 100, False, first=True)
        if period == 1:
            short_block(sets[0][0], 200, True, first=True)
        blocks += [block for beam in order for block in sets[beam]]
    run.send(blocks)

    await run.bench.drain_while_streaming()
    counters = await run.bench.finish()
    run.check_writebacks()
    assert_quiet(run.bench, counters)
    check_series(run, 4, {(0, 0): "SSSC", (1, 1): "SSCC"}, {(0, 0): "0100", (1, 1): "1000"})
    check_counters(counters, CNT_SHORT=2, CNT_GAP=0, CNT_CTX_ABSENT=4)
