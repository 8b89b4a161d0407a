"""Short spectra at the boundaries of index sets, on the small build."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra

# PLAN_ROWS[0] is 80 here, the largest of the small build
BAND_TOP = 419
FILL = 0x5A
SLACK = 300
SHORT_BEATS = 3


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


# Counters and the one set sent
async def check_one_short_set(bench, count, last_beam):
    counters = {}
    for register in ("CNT_SPECTRA", "CNT_SHORT", "CNT_OVERFLOW", "CNT_RESTART", "CNT_SETS"):
        counters[register] = await bench.read(register)
    bench.figure(", ".join(f"{key} {value}" for key, value in counters.items()))
    if counters["CNT_OVERFLOW"] or counters["CNT_SPECTRA"] != bench.beams * count - 1:
        bench.miss(f"{counters['CNT_SPECTRA']} of {bench.beams * count - 1} spectra admitted, "
                   f"{counters['CNT_OVERFLOW']} lost to a full input FIFO")
    if counters["CNT_SHORT"] != 1:
        bench.miss(f"CNT_SHORT {counters['CNT_SHORT']} for one short spectrum")

    sets = [(item["beam"], item["index"], len(item["blocks"])) for item in bench.observed_sets()]
    if sets != [(last_beam, 0, bench.trials)]:
        bench.miss(f"sent {sets}, expected beam {last_beam}'s block set 0 alone and whole")


@cocotb.test()
async def test_latency_behind_a_short_spectrum(dut):
    """Beam 1's spectrum of the index before block 0's closing spectrum stops short, and beam 0's header of the
    closing index ends it at the absorbed interval, so the input FIFO holds it and both closing spectra. Beam 0
    starts one index late and has no block 0, so beam 1's set is the only one ready, and its first header must come
    within the latency bound."""
    bench = FdmtBench(dut, seed=43, write_latency=100, read_latency=100)
    build = await bench.start()
    await bench.configure(top=BAND_TOP, beams=2, fill=FILL)
    interval = bench.interval()
    last_beam = bench.beams - 1
    closing = bench.model.closing(0)
    count = closing + 1 + 8
    spectra = Spectra(build, 43, count)

    # every index at the absorbed interval
    for index in range(count):
        beats = 0
        for beam in range(bench.beams):
            if index == 0 and beam != last_beam:
                continue
            kept = SHORT_BEATS if beam == last_beam and index == closing - 1 else None
            bench.send(beam, index, spectra(beam, index), data_beats=kept)
            beats += 1 + (build.data_beats if kept is None else kept)
        bench.idle_clocks(interval - beats)
    await bench.drain()
    bench.compare()
    await bench.check_counters()

    # the stimulus as accepted: the short spectrum ended by the closing set's first header
    headers = {}
    for cycle, tdata, tuser, _ in bench.source.accepted:
        if tuser & 1:
            headers[(tuser >> 1 & 0x7, tdata)] = cycle
    before = headers[(0, closing - 1)]
    ending = headers[(0, closing)]
    done = bench.source.accepted[bench.sent_spectra[(last_beam, closing)] - 1][0]
    bench.figure(f"beam {last_beam}'s spectrum {closing - 1} has {SHORT_BEATS} data beats and is ended by beam 0's "
                 f"header {ending - before} clocks after the set's first header, beam {last_beam}'s closing "
                 f"spectrum {closing} complete {done - ending} clocks after that header")
    if ending - before != interval:
        bench.miss(f"the closing set came {ending - before} clocks after the set before it, the stimulus meant "
                   f"{interval}")

    await check_one_short_set(bench, count, last_beam)
    latencies = bench.latency_figures()
    bound = bench.latency_bound()
    if latencies:
        bench.figure(f"first header {max(latencies)} clocks after the closing spectrum is complete, the "
                     f"specification's bound {bound} at F = {BAND_TOP} (PLAN_ROWS[0] {bench.plan.totals[0]}, L = 100)")
        if max(latencies) > bound:
            bench.miss(f"latency {max(latencies)} clocks above the bound of {bound}")
    else:
        bench.miss("no latency measured")
    bench.report("latency behind a short spectrum")


@cocotb.test()
async def test_latency_from_the_ending_header(dut):
    """Beam 1's closing spectrum of block 0 stops short, and beam 0's header of the next index ends it a latency
    bound after its last data beat. The set can only become ready at that header, and its first header must come
    within the bound of it. Beam 0 starts one index late and has no block 0, so the set is the only one ready."""
    bench = FdmtBench(dut, seed=44, write_latency=100, read_latency=100)
    build = await bench.start()
    await bench.configure(top=BAND_TOP, beams=2, fill=FILL)
    interval = bench.interval()
    bound = bench.latency_bound()
    last_beam = bench.beams - 1
    closing = bench.model.closing(0)
    count = closing + 1 + 8
    spectra = Spectra(build, 44, count)

    # every index at the absorbed interval, with a bound's wait after the short closing spectrum
    for index in range(count):
        beats = 0
        for beam in range(bench.beams):
            if index == 0 and beam != last_beam:
                continue
            kept = SHORT_BEATS if beam == last_beam and index == closing else None
            bench.send(beam, index, spectra(beam, index), data_beats=kept)
            beats += 1 + (build.data_beats if kept is None else kept)
        bench.idle_clocks(bound if index == closing else interval - beats)
    await bench.drain()
    bench.compare()
    await bench.check_counters()

    # the stimulus as accepted
    last_data = bench.source.accepted[bench.sent_spectra[(last_beam, closing)] - 1][0]
    headers = {}
    for cycle, tdata, tuser, _ in bench.source.accepted:
        if tuser & 1:
            headers[(tuser >> 1 & 0x7, tdata)] = cycle
    ending = headers[(0, closing + 1)]
    complete = bench.completion_clock(last_beam, closing)
    bench.figure(f"beam {last_beam}'s closing spectrum {closing} has {SHORT_BEATS} data beats and is ended by beam "
                 f"0's header {ending - last_data} clocks after its last data beat")
    if complete != ending:
        bench.miss(f"the closing spectrum counts as complete at clock {complete}, its ending header went in at "
                   f"{ending}")
    if ending - last_data <= bound:
        bench.miss(f"the ending header came {ending - last_data} clocks after the last data beat, the stimulus "
                   f"meant more than the bound of {bound}")

    await check_one_short_set(bench, count, last_beam)
    entries = bench.set_latencies()
    if entries:
        entry = entries[0]
        bench.figure(f"first header {entry['latency']} clocks after the ending header "
                     f"({entry['item']['blocks'][0][0] - last_data} after the last data beat), the specification's "
                     f"bound {bound} at F = {BAND_TOP} (PLAN_ROWS[0] {bench.plan.totals[0]}, L = 100)")
        if entry["latency"] <= 0:
            bench.miss(f"first header {-entry['latency']} clocks before the header that completes the closing "
                       "spectrum")
        if entry["latency"] > bound:
            bench.miss(f"latency {entry['latency']} clocks above the bound of {bound}")
        if entry["sets_ahead"]:
            bench.miss(f"{entry['sets_ahead']} sets sent ahead of the one measured")
    else:
        bench.miss("no latency measured")
    bench.report("latency from the header that ends the closing spectrum")
