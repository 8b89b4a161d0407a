"""Corner turn unit tests."""

import cocotb
from cocotb.triggers import RisingEdge

from turn_bench import TurnBench

# Rows a clock that the turn unit must take while the memory keeps up, from the stage-1 budget of one
# row a clock
ROW_RATE_TARGET = 0.99


def expected_events(spectra, flush_at_end):
    """Each beam's written-through and restart events as the specification gives them, in order."""
    beams = {}
    for spectrum in spectra:
        state = beams.setdefault(spectrum.beam, dict(live=False, newest=-1, mask=set(), tile=None, events=[]))
        fresh = spectrum.restart
        tile = spectrum.index // 8
        if state["mask"] and (fresh or tile != state["tile"]):
            state["events"].append(("wt", state["tile"] * 8 + max(state["mask"])))
            state["mask"] = set()
        if fresh:
            lower = state["live"] and spectrum.index <= state["newest"]
            state["events"].append(("restart", spectrum.index, int(lower)))
        state["live"] = True
        state["newest"] = spectrum.index
        state["tile"] = tile
        state["mask"].add(spectrum.index % 8)
        if spectrum.index % 8 == 7:
            state["events"].append(("wt", spectrum.index))
            state["mask"] = set()
    if flush_at_end:
        for state in beams.values():
            if state["mask"]:
                state["events"].append(("wt", state["tile"] * 8 + max(state["mask"])))
    return {beam: state["events"] for beam, state in beams.items()}


def seen_events(bench):
    seen = {}
    for event in bench.events:
        if event[0] == "lost":
            continue
        kind, beam = event[0], event[1]
        seen.setdefault(beam, []).append((kind,) + tuple(event[2:]))
    return seen


def compare_events(bench, spectra, flush_at_end):
    expected = expected_events(spectra, flush_at_end)
    seen = seen_events(bench)
    for beam in sorted(set(expected) | set(seen)):
        want = expected.get(beam, [])
        got = seen.get(beam, [])
        bench.check(got == want, f"beam {beam} events {got[:12]} differ from {want[:12]}")


async def run_and_flush(bench):
    """Send everything, then disable and let the upstream units report idle, so open tiles flush."""
    await bench.wait_drained()
    bench.enable = 0
    await bench.wait_idle()


@cocotb.test()
async def test_tiles_in_order(dut):
    """Both beams at full rate with 100-clock responses: one beat per row at every slot 7, nothing
    else, and the written-through index at each tile end."""
    bench = TurnBench(dut, seed=11)
    await bench.start()
    bench.send_indices(range(bench.beams if bench.build_name == "small" else 2), range(64))
    spectra = list(bench.spectra)
    await run_and_flush(bench)
    compare_events(bench, spectra, flush_at_end=True)
    rate = bench.rows_accepted / max(1, bench.offered_cycles)
    beats = bench.writes
    dut._log.info(f"rows {bench.rows_accepted}, beats {beats}, rows taken per offered clock {rate:.4f} "
                  f"(target {ROW_RATE_TARGET})")
    bench.check(beats == len(spectra) // 8 * bench.rows, f"{beats} beats for {len(spectra)} spectra")
    bench.check(rate >= ROW_RATE_TARGET, f"row rate {rate:.4f} below {ROW_RATE_TARGET}")
    bench.finish()


@cocotb.test()
async def test_partial_tiles_at_restarts(dut):
    """A gap that leaves a partial tile, a gap that is not a multiple of 8, a restart flag on the
    next index and a restart to a lower index: each flushes the received slots only."""
    bench = TurnBench(dut, seed=12)
    await bench.start()
    for index in range(0, 20):
        bench.send(0, index)
        bench.send(1, index)
    for index in range(29, 41):
        bench.send(0, index)
    bench.send(0, 41, restart=True)
    for index in range(42, 45):
        bench.send(0, index)
    for index in range(3, 13):
        bench.send(0, index)
    for index in range(20, 27):
        bench.send(1, index)
    spectra = list(bench.spectra)
    await run_and_flush(bench)
    compare_events(bench, spectra, flush_at_end=True)
    bench.finish()


@cocotb.test()
async def test_write_errors(dut):
    """A failed write loses its tile, still counts for the written-through index and is counted."""
    bench = TurnBench(dut, seed=13)
    await bench.start()
    failed = [bench.ring_address(1, 3, 8), bench.ring_address(1, 5, 8), bench.ring_address(0, 0, 24)]
    bench.error_addresses = set(failed)
    bench.send_indices(range(2), range(40))
    spectra = list(bench.spectra)
    await run_and_flush(bench)
    compare_events(bench, spectra, flush_at_end=True)
    lost = [event[1:] for event in bench.events if event[0] == "lost"]
    bench.check(lost == [(1, 8, 15), (0, 24, 31)], f"lost tiles {lost}")
    bench.check(bench.werr_pulses == len(failed), f"{bench.werr_pulses} error pulses for {len(failed)} errors")
    dut._log.info(f"lost tiles {lost}, write error pulses {bench.werr_pulses}")
    bench.finish()


@cocotb.test()
async def test_disable_flush_and_enable(dut):
    """A disable flushes every open tile once the upstream units are idle, and the unit goes idle.
    The next run's first spectra restart their beams."""
    bench = TurnBench(dut, seed=14)
    await bench.start()
    bench.send_indices(range(2), range(13))
    spectra = list(bench.spectra)
    await run_and_flush(bench)
    compare_events(bench, spectra, flush_at_end=True)
    strobes = bench.writes
    bench.check(int(dut.turn_idle.value) == 1, "not idle after the disable flush")
    bench.enable = 1
    for _ in range(10):
        await RisingEdge(dut.clk)
    bench.send(0, 500, restart=True)
    bench.send(1, 2, restart=True)
    bench.send_indices(range(2), [])
    for index in range(501, 510):
        bench.send(0, index)
    spectra += list(bench.spectra)
    await run_and_flush(bench)
    compare_events(bench, spectra, flush_at_end=True)
    dut._log.info(f"beats before the enable {strobes}, after {bench.writes}")
    bench.finish()


@cocotb.test()
async def test_backpressure_and_long_latency(dut):
    """Random stalls on AW, W and B, gaps in the rows and 300-clock responses."""
    bench = TurnBench(dut, seed=15)
    bench.aw_ready = 0.6
    bench.w_ready = 0.5
    bench.b_gap = 0.3
    bench.row_gap = 0.3
    bench.latency = 300
    await bench.start()
    bench.send_indices(range(2), range(5, 70))
    spectra = list(bench.spectra)
    await run_and_flush(bench)
    compare_events(bench, spectra, flush_at_end=True)
    dut._log.info(f"beats {bench.writes} in {bench.cycle} clocks")
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic closes every port, and the unit starts afresh after it, including
    an access in the first clock after the reset ends."""
    bench = TurnBench(dut, seed=16)
    await bench.start()
    bench.send_indices(range(2), range(30))
    for _ in range(400):
        await RisingEdge(dut.clk)
    await bench.reset()
    bench.events = []
    bench.memory = {}
    bench.send_indices(range(2), range(100, 124))
    spectra = list(bench.spectra)
    await run_and_flush(bench)
    compare_events(bench, spectra, flush_at_end=True)
    bench.finish()
