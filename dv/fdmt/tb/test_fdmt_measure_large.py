"""Input of the large build at the specification's absorbed interval, faster than one set every sample."""

import cocotb

from test_fdmt_measure import input_run


@cocotb.test()
async def test_absorbed_interval_input(dut):
    """8 beams with every trial, one index set every 8 * (PLAN_ROWS[0] + 64) clocks (16,920 at F = 2,264)."""
    await input_run(dut, absorbed=True)
