"""Short spectra at the boundaries of index sets, on the small build."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra

# PLAN_ROWS[0] is 80 here, the largest of the small build
BAND_TOP = 419
FILL = 0x5A
SLACK = 300


async def short_spectra(dut, seed, name, shortest_after_short):
    """Both beams' spectra of every index back to back, the index sets 2 (PLAN_ROWS[0] + 64) + 300 clocks apart.
    Beam 1's spectrum of every fifth index stops after 0 to 7 data beats without tlast, so beam 0's header of the
    next index ends it. With shortest_after_short the set after each short spectrum comes at the shortest interval
    that the input is specified to absorb."""
    bench = FdmtBench(dut, seed=seed, write_latency=100, read_latency=100)
    build = await bench.start()
    await bench.configure(top=BAND_TOP, beams=2, fill=FILL)
    absorbed = bench.interval()
    spacing = absorbed + SLACK
    blocks = 3
    count = blocks * build.block + build.trials + 8
    spectra = Spectra(build, seed, count)

    shorts = 0
    gaps = []
    for index in range(count):
        short = index % 5 == 0 and index < count - 1
        beats = 0
        for beam in range(bench.beams):
            kept = index // 5 % 8 if short and beam == bench.beams - 1 else None
            bench.send(beam, index, spectra(beam, index), data_beats=kept)
            beats += 1 + (build.data_beats if kept is None else kept)
        shorts += short
        gap = absorbed if short and shortest_after_short else spacing
        gaps.append(gap)
        bench.idle_clocks(gap - beats)
    await bench.drain()
    bench.compare()
    await bench.check_counters()

    # the stimulus itself: first headers of consecutive sets as far apart as intended
    headers = [cycle for cycle, _, tuser, _ in bench.source.accepted if tuser & 1 and not tuser >> 1 & 0x7]
    seen = [later - earlier for earlier, later in zip(headers, headers[1:])]
    if seen != gaps[:len(seen)]:
        wrong = next(number for number, pair in enumerate(zip(seen, gaps)) if pair[0] != pair[1])
        bench.miss(f"sets {wrong} and {wrong + 1} went in {seen[wrong]} clocks apart, the stimulus meant "
                   f"{gaps[wrong]}")

    counters = {}
    for register in ("CNT_SPECTRA", "CNT_SHORT", "CNT_OVERFLOW", "CNT_RESTART", "CNT_SETS"):
        counters[register] = await bench.read(register)
    sets = bench.observed_sets()
    text = f"{count} indices, {shorts} short spectra, sets {spacing} clocks apart"
    if shortest_after_short:
        text += f" and {absorbed} after a short one"
    bench.figure(f"{text}, {len(sets)} block sets sent, "
                 + ", ".join(f"{key} {value}" for key, value in counters.items()))
    if counters["CNT_OVERFLOW"]:
        bench.miss(f"{counters['CNT_OVERFLOW']} spectra lost to a full input FIFO")
    if counters["CNT_SPECTRA"] != bench.beams * count:
        bench.miss(f"{counters['CNT_SPECTRA']} of {bench.beams * count} spectra admitted")
    if counters["CNT_SHORT"] != shorts:
        bench.miss(f"CNT_SHORT {counters['CNT_SHORT']} for {shorts} short spectra")
    if counters["CNT_RESTART"] != bench.beams:
        bench.miss(f"CNT_RESTART {counters['CNT_RESTART']}, only the first spectrum of each beam restarts it")
    if len(sets) != bench.beams * blocks or any(len(item["blocks"]) != bench.trials for item in sets):
        bench.miss(f"{len(sets)} block sets sent, expected {blocks} whole sets of each beam")
    bench.report(name)


@cocotb.test()
async def test_short_spectra_at_set_boundaries(dut):
    """Every short spectrum is ended by the next set's first header and costs no other spectrum."""
    await short_spectra(dut, 41, "short spectra at set boundaries", False)


@cocotb.test()
async def test_short_spectrum_before_the_shortest_interval(dut):
    """As above, with the set after each short spectrum at ACTIVE.beams * (PLAN_ROWS[0] + 64) clocks."""
    await short_spectra(dut, 42, "short spectrum before the shortest interval", True)
