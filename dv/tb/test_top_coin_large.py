"""Large build: cross-beam coincidence over eight active beams, in the flag and the drop mode."""

import cocotb
from mfb_model import ADDRESS, decode_candidate, decode_header

from mfb_bench import Bench
from mfb_driver import RESP_OKAY
from mfb_stimulus import Pulse, Traffic

BEAMS = 8
TRIALS = 3
PERIODS = 3
TRIGGER_LATENCY_LIMIT = 4096
BLOCK_PERIOD_CLOCKS = 25_165_824
COIN_COUNTERS = ("CNT_COIN_FLAG", "CNT_COIN_DROP", "CNT_COIN_VETO", "CNT_COIN_PARTIAL")
FLAG, DROP, VETO = 1, 2, 1 << 4
INTERFERENCE_SNR = 30.0

# Interference reaches six beams at once in period 1, and again, a different six over other trials, 320 raw samples
# later. Beams 0 and 1 also share a pair of weaker pulses, which two beams cannot make interference. Most clusters of
# the large build end near enough to the block end to be carried, so they reach period 2's lists.
EVENTS = [
    dict(period=1, arrival=300.0, level=1, trials=(0, 1), beams=(0, 1, 2, 3, 4, 7)),
    dict(period=1, arrival=620.0, level=2, trials=(1, 2), beams=(2, 3, 4, 5, 6, 7)),
]
PAIR = dict(period=1, arrival=860.0, level=0, trials=(1, 2), beams=(0, 1), snr=16.0)

# Pulses that must stay unflagged: one beam alone at another time, and a beam at an event's time but one trial
# beyond the event's trials, with COIN_TRIAL at 0
LONE = [
    dict(period=1, beam=6, trial=0, arrival=460.0, level=1, snr=25.0),
    dict(period=1, beam=5, trial=2, arrival=300.0, level=1, snr=25.0),
    dict(period=1, beam=0, trial=0, arrival=620.0, level=2, snr=25.0),
]

# Beams close their sets in a different order in each period, so that interference beams arrive before and after
# the others
BEAM_ORDER = {0: list(range(BEAMS)), 1: [3, 5, 0, 6, 1, 7, 2, 4], 2: [7, 0, 5, 2, 6, 4, 1, 3]}


def pulses_of(traffic, period, beam):
    index = traffic.period_index(period)
    pulses = []
    for event in EVENTS:
        if event["period"] == period and beam in event["beams"]:
            pulses += [Pulse(beam, trial, index, event["arrival"] + 0.25 * beam, event["level"], 0, 0,
                             INTERFERENCE_SNR) for trial in event["trials"]]
    if period == PAIR["period"] and beam in PAIR["beams"]:
        pulses += [Pulse(beam, trial, index, PAIR["arrival"], PAIR["level"], 1, 0, PAIR["snr"])
                   for trial in PAIR["trials"]]
    pulses += [Pulse(beam, lone["trial"], index, lone["arrival"], lone["level"], 0, 0, lone["snr"])
               for lone in LONE if lone["period"] == period and lone["beam"] == beam]
    return pulses


# A beam that stops: beam 5 sends periods 0 and 1 only, so from period 2 on no list's rule holds. The lists wait
# until the list limit of 32 forces the oldest out, partial, and the drain judges the rest.
STOP_TRIALS = 1
STOP_PERIODS = 8
STOPPED_BEAM = 5
STOP_EVENTS = [
    dict(period=1, arrival=300.0, level=1, beams=(0, 2, 3, 4, 6)),
    dict(period=3, arrival=420.0, level=2, beams=(1, 2, 3, 4)),
    dict(period=5, arrival=610.0, level=1, beams=(0, 3, 6, 7)),
]


def stopped_beam_blocks(traffic):
    blocks = []
    for period in range(STOP_PERIODS):
        index = traffic.period_index(period)
        beams = [beam for beam in BEAM_ORDER[period % 3] if period < 2 or beam != STOPPED_BEAM]
        for beam in beams:
            pulses = [Pulse(beam, 0, index, event["arrival"] + 0.5 * beam, event["level"], 1, 0, INTERFERENCE_SNR)
                      for event in STOP_EVENTS if event["period"] == period and beam in event["beams"]]
            blocks += traffic.block_set(period, beam, pulses)
    return blocks


def near(candidate, index, arrival, level):
    return abs(candidate["toa"] / 16.0 - (index + arrival)) < 2 * 32 << level


async def read_coin_counters(bench):
    values = {}
    for name in COIN_COUNTERS:
        values[name] = await bench.driver.read_value(ADDRESS[name])
    return values


def trigger_latencies(bench):
    """Clocks from the close of a trigger's own block set to its last beat, for every trigger sent."""
    model = bench.model
    latencies = []
    for number, cycle in bench.scoreboard.trigger_outcomes:
        if cycle is None:
            continue
        header = decode_header(model.lists[model.trigger_lists[number]][0])
        closed = bench.set_close_cycle(header["beam"], header["index"])
        if not header["flush"] and closed is not None:
            latencies.append(cycle - closed)
    return latencies


def list_latencies(bench):
    """Clocks from the close of the set whose list completed a list's judgement to the list's last ring write."""
    model = bench.model
    ring = bench.feed.list_cycles()
    latencies = []
    drained = 0
    for number, position in bench.scoreboard.list_outcomes:
        if position is None:
            continue
        closer = model.judged_by[number]
        if closer is None:
            drained += 1
            continue
        header = decode_header(model.lists[closer][0])
        closed = bench.set_close_cycle(header["beam"], header["index"])
        if not header["flush"] and closed is not None:
            latencies.append(ring[position][0] - closed)
    return latencies, drained


async def run_coincidence(dut, seed, mode, trials=TRIALS, blocks_of=None):
    bench = Bench(dut, seed=seed)
    await bench.start(beams=BEAMS, trials=trials)
    build = bench.build
    assert build.name == "large", f"this test needs the large build, the block reports {build.name}"
    coin_beams = await bench.driver.read_value(ADDRESS["COIN_BEAMS"])
    assert coin_beams == 3, f"COIN_BEAMS resets to {coin_beams}, the large build's reset value is 3"
    await bench.driver.write(ADDRESS["COIN_TRIAL"], 0, expect=RESP_OKAY)
    await bench.driver.write(ADDRESS["COIN_CTRL"], mode, expect=RESP_OKAY)
    traffic = Traffic(build, seed, beams=BEAMS, trials=trials)
    await bench.enable()

    if blocks_of is None:
        blocks = []
        for period in range(PERIODS):
            for beam in BEAM_ORDER[period]:
                blocks += traffic.block_set(period, beam, pulses_of(traffic, period, beam))
    else:
        blocks = blocks_of(traffic)
    await bench.run(blocks)
    counters = await bench.finish()
    coin = await read_coin_counters(bench)
    for name in COIN_COUNTERS:
        if coin[name] != bench.model.counters[name]:
            bench.env.error(f"{name} is {coin[name]}, the model counts {bench.model.counters[name]}")
    bench.assert_clean()
    return bench, traffic, counters, coin


def candidates_by_list(bench):
    out = []
    for records in bench.driver.lists:
        header = decode_header(records[0])
        out += [(header, decode_candidate(record)) for record in records[1:]]
    return out


def check_stimulus(bench, traffic, mode):
    """The injected pulses did what the test is about: events flagged, the pair and the lone pulses not."""
    seen = candidates_by_list(bench)
    model = bench.model
    errors = []
    for event in EVENTS:
        index = traffic.period_index(event["period"])
        period = event["period"]
        for beam in event["beams"]:
            mine = [c for h, c in seen if h["beam"] == beam and near(c, index, event["arrival"], event["level"])
                    and c["trial_lo"] <= event["trials"][-1] and c["trial_hi"] >= event["trials"][0]]
            if mode == FLAG and not any(c["interference"] for c in mine):
                errors.append(f"period {period} beam {beam}: no flagged record at {event['arrival']}")
            if mode == DROP and mine:
                errors.append(f"period {period} beam {beam}: {len(mine)} records at {event['arrival']} not removed")
    index = traffic.period_index(PAIR["period"])
    pair = [c for h, c in seen if h["beam"] in PAIR["beams"] and near(c, index, PAIR["arrival"], PAIR["level"])]
    # A pair record judged before its partner arrives keeps an empty mask, so only one mask must be set
    if len(pair) < 2 or any(c["interference"] for c in pair) or not any(c["coin_mask"] for c in pair):
        errors.append(f"the two-beam pair gave {[(c['beam'], c['coin_mask'], c['interference']) for c in pair]}")
    for lone in LONE:
        index = traffic.period_index(lone["period"])
        mine = [c for h, c in seen if h["beam"] == lone["beam"] and near(c, index, lone["arrival"], lone["level"])
                and c["trial_lo"] <= lone["trial"] <= c["trial_hi"]]
        if not mine or any(c["interference"] for c in mine):
            errors.append(f"lone pulse {lone}: {[(c['coin_mask'], c['interference']) for c in mine]}")
    if model.counters["CNT_COIN_FLAG"] < sum(len(event["beams"]) for event in EVENTS):
        errors.append(f"the model flags only {model.counters['CNT_COIN_FLAG']} records")
    return errors


def report_latencies(bench):
    log = bench.env.log
    triggers = trigger_latencies(bench)
    lists, drained = list_latencies(bench)
    worst_trigger = max(triggers, default=None)
    worst_list = max(lists, default=None)
    log.info("%-62s %-14s %-12s %s", "quantity", "limit", "measured", "result")
    log.info("%-62s %-14s %-12s %s", f"trigger after its set's close, worst of {len(triggers)}",
             f"{TRIGGER_LATENCY_LIMIT:,}", f"{worst_trigger}",
             "met" if worst_trigger is not None and worst_trigger <= TRIGGER_LATENCY_LIMIT else "MISSED")
    log.info("%-62s %-14s %-12s %s", f"list after the close completing its judgement, worst of {len(lists)}",
             f"{BLOCK_PERIOD_CLOCKS:,}", f"{worst_list}",
             "met" if worst_list is not None and worst_list <= BLOCK_PERIOD_CLOCKS else "MISSED")
    log.info("%d lists were judged at the drain and are not timed", drained)
    assert triggers and worst_trigger <= TRIGGER_LATENCY_LIMIT, f"trigger latency {worst_trigger} clocks"
    assert lists and worst_list <= BLOCK_PERIOD_CLOCKS, f"list latency {worst_list} clocks"


@cocotb.test()
async def test_large_coincidence_flag(dut):
    """Flag mode with the trigger veto: two bursts of interference, each in six of the eight beams, COIN_BEAMS 3."""
    bench, traffic, counters, coin = await run_coincidence(dut, 631, FLAG | VETO)
    errors = check_stimulus(bench, traffic, FLAG)
    assert not errors, "; ".join(errors)
    assert coin["CNT_COIN_VETO"] > 0, "no trigger was vetoed"
    assert coin["CNT_COIN_DROP"] == 0
    report_latencies(bench)


@cocotb.test()
async def test_large_coincidence_drop(dut):
    """Drop mode without the veto on the same traffic: the interference records leave the lists."""
    bench, traffic, counters, coin = await run_coincidence(dut, 641, DROP)
    errors = check_stimulus(bench, traffic, DROP)
    assert not errors, "; ".join(errors)
    assert coin["CNT_COIN_DROP"] == coin["CNT_COIN_FLAG"] > 0
    assert coin["CNT_COIN_VETO"] == 0
    report_latencies(bench)


@cocotb.test()
async def test_large_coincidence_stopped_beam(dut):
    """Drop mode with the veto while one of eight beams stops: lists forced out partial, the rest at the drain."""
    bench, traffic, counters, coin = await run_coincidence(dut, 651, DROP | VETO, trials=STOP_TRIALS,
                                                           blocks_of=stopped_beam_blocks)
    model = bench.model
    headers = [decode_header(records[0]) for records in bench.driver.lists]
    forced = [number for number, closer in enumerate(model.judged_by)
              if closer is not None and decode_header(model.lists[number][0])["partial"]]
    drained = [number for number, closer in enumerate(model.judged_by) if closer is None]
    bench.env.log.info("%d lists, %d forced out partial, %d judged at the drain, %d partial in all", len(headers),
                       len(forced), len(drained), coin["CNT_COIN_PARTIAL"])
    assert forced, "no list was forced out by the list limit"
    assert drained, "no list waited for the drain"
    assert coin["CNT_COIN_PARTIAL"] == sum(header["partial"] for header in headers) > 0
    assert coin["CNT_COIN_DROP"] > 0 and coin["CNT_COIN_VETO"] > 0
    report_latencies(bench)
