"""Coincidence registers of the large build, whose COIN_BEAMS reset and range differ from the small one's."""

import cocotb

from test_regs import COIN, COIN_RESET, RegsBench, coin_outputs, coin_values

BEAMS = 8
RESET = dict(COIN_RESET, COIN_BEAMS=3)


@cocotb.test()
async def coin_registers_large_build(dut):
    """COIN_BEAMS resets to 3 and takes 1 to 7 in the large build, and refuses 0 and 8 to 15."""
    bench = RegsBench(dut)
    await bench.start()
    assert await coin_values(bench) == {name: (value, "OKAY") for name, value in RESET.items()}
    assert coin_outputs(dut) == RESET

    for value in (0, BEAMS, 9, 15):
        assert await bench.write(COIN["COIN_BEAMS"], value) == "SLVERR", value
    assert await bench.read(COIN["COIN_BEAMS"]) == (3, "OKAY")
    for value in range(1, BEAMS):
        assert await bench.write(COIN["COIN_BEAMS"], value) == "OKAY", value
        assert await bench.read(COIN["COIN_BEAMS"]) == (value, "OKAY")
        assert int(dut.regs_coin_beams.value) == value
