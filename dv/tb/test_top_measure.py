"""Measurements against the requirements' targets: time of arrival, S/N, tau choice and trigger latency."""

import os

import cocotb
import numpy as np
from mfb_model import Build, decode_candidate, decode_header, reference
from mfb_model.records import trigger_beats
from mfb_model.templates import level_sums

from mfb_bench import Bench
from mfb_stimulus import Pulse, Traffic
from mfb_tau import check_tau_choice, check_tau_lists

TOA_TARGET_FRACTION = 0.95
TOA_TOLERANCE_LEVEL_SAMPLES = 0.25
SNR_TOLERANCE = 0.02
# The short run must decide the 90% line in every S/N band, but the tau holder sits within a point or two of it on
# this build, so no sample that CI can run decides it (doc/verification.rst). The large build runs about 8 s a
# series-block on the simulator, so the block runs 40 pulses and must give every list of the model, and the model
# alone takes the verdict on 1,200 pulses a band, which decides a band at 87% or below, or at 92.5% or above.
TAU_PULSES = 40
TAU_MODEL_PULSES = 4800
TRIGGER_LATENCY_LIMIT = 4096
MEASURE_TRIALS = 8

# The long run (make measure) asks for this many pulses per target and this many back-to-back periods
LONG_PULSES = int(os.environ.get("MFB_MEASURE_PULSES", "0"))
LONG_PERIODS = int(os.environ.get("MFB_MEASURE_PERIODS", "0"))
TRIGGER_PERIODS = 3
TRIGGER_ALL = 0x80000


def candidates_of(bench):
    out = []
    for records in bench.driver.lists:
        header = decode_header(records[0])
        for record in records[1:]:
            fields = decode_candidate(record)
            fields["list_index"] = header["index"]
            out.append(fields)
    return out


def match(pulse, candidates, build):
    """The reported cluster nearest the pulse whose trials include the pulse's trial."""
    truth = pulse.index + pulse.arrival
    reach = 2 * build.taps << pulse.level
    near = [c for c in candidates if c["beam"] == pulse.beam and c["trial_lo"] <= pulse.trial <= c["trial_hi"]
            and abs(c["toa"] / 16.0 - truth) < reach]
    return min(near, key=lambda c: abs(c["toa"] / 16.0 - truth)) if near else None


def float_snr(bench, candidate):
    """S/N of the float filter bank on input normalized by the statistics that the block used."""
    for entry in bench.model.trace:
        if (entry["beam"], entry["trial"]) != (candidate["beam"], candidate["trial"]):
            continue
        for peak, member in entry["peaks"]:
            # Two templates can stamp the same time, so the S/N and template pick the peak
            if (member.toa, peak.level, peak.snr, peak.template) != \
                    (candidate["toa"], candidate["level"], candidate["snr"], candidate["template"]) or peak.offset < 0:
                continue
            samples = bench.block_samples[(entry["beam"], entry["trial"], entry["index"])]
            stats = entry["stats"][peak.level]
            values = level_sums(samples, peak.level)
            normalized = reference.normalize_with_stats(values, stats.baseline, stats.sigma)
            responses = reference.outputs(normalized, bench.bank.shapes)
            snr, _, _ = reference.peak(responses, max(0, peak.offset - 1), peak.offset + 2)
            return snr
    return None


def trigger_latencies(bench):
    lists_by_record = {}
    for records in bench.driver.lists:
        header = decode_header(records[0])
        for record in records[1:]:
            lists_by_record[trigger_beats(record)] = header
    latencies = []
    for beat0, beat1, cycle in bench.env.trig_sink.triggers[bench.trigger_start:]:
        header = lists_by_record.get((beat0, beat1))
        if header is None or header["flush"]:
            continue
        closed = bench.set_close_cycle(header["beam"], header["index"])
        if closed is not None:
            latencies.append((cycle - closed, header["beam"], header["index"]))
    return latencies


def report(log, rows, misses):
    # Every line carries a marker, so that the long run can print the table from the log
    log.info("MEASURE %-54s %-24s %s", "target", "measured", "result")
    for target, measured, met in rows:
        result = "met" if met is True else "MISSED" if met is False else met
        log.info("MEASURE %-54s %-24s %s", target, measured, result)
    if misses:
        log.info("MEASURE misses:")
        for line in misses:
            log.info("MEASURE   %s", line)


async def run_pulses(dut, seed, tau_states, snr_range):
    """One beam of eight trials. The large build keeps 16 clusters a list, so it takes more pulses a set.

    The short run sends a fixed number of periods. The long run adds periods until it has injected the pulses
    it was asked for.
    """
    bench = Bench(dut, seed=seed, trace=True, trigger_ready=1.0)
    await bench.start(beams=1, trials=MEASURE_TRIALS)
    build = bench.build
    periods, per_set = (7, 8) if build.name == "large" else (16, 3)
    traffic = Traffic(build, seed, beams=1, trials=MEASURE_TRIALS)
    await bench.enable()
    blocks = []
    period = 0
    while period < periods or len(traffic.pulses) < LONG_PULSES:
        pulses = traffic.random_pulses(period, 0, per_set, snr_range=snr_range,
                                       tau_states=tau_states) if period else []
        blocks += traffic.block_set(period, 0, pulses)
        period += 1
    await bench.run(blocks)
    await bench.finish()
    return bench, traffic


@cocotb.test()
async def test_time_and_snr_accuracy(dut):
    """Unscattered Gaussian pulses at S/N 12 to 50: time of arrival and S/N against the float reference."""
    bench, traffic = await run_pulses(dut, 501, [0], (12.0, 50.0))
    build = bench.build
    candidates = candidates_of(bench)
    misses = []
    toa_good = 0
    snr_good = 0
    snr_checked = 0
    for pulse in traffic.pulses:
        found = match(pulse, candidates, build)
        label = (f"beam {pulse.beam} trial {pulse.trial} index {pulse.index} arrival {pulse.arrival:.3f} "
                 f"level {pulse.level} width {pulse.width} S/N {pulse.snr:.1f}")
        if found is None:
            misses.append(f"not reported: {label}")
            continue
        # The yardstick is a sample of the level the pulse was made at, whatever level reported it
        error = abs(found["toa"] / 16.0 - (pulse.index + pulse.arrival)) / (1 << pulse.level)
        if error <= TOA_TOLERANCE_LEVEL_SAMPLES:
            toa_good += 1
        else:
            misses.append(f"ToA off by {error:.3f} level samples, reported at level {found['level']} by "
                          f"template {found['template']}: {label}")
        expected = float_snr(bench, found)
        if expected is None:
            misses.append(f"no float reference for the reported peak: {label}")
            continue
        snr_checked += 1
        deviation = abs(found["snr"] / 256.0 - expected) / expected
        if deviation <= SNR_TOLERANCE:
            snr_good += 1
        else:
            misses.append(f"S/N {found['snr'] / 256.0:.2f} against float {expected:.2f}: {label}")

    total = len(traffic.pulses)
    latencies = trigger_latencies(bench)
    worst = max((latency for latency, _, _ in latencies), default=None)
    found = [match(pulse, candidates, build) for pulse in traffic.pulses]
    unscattered = sum(1 for candidate in found if candidate is not None and candidate["tau_state"] == 0)
    reported = sum(1 for candidate in found if candidate is not None)
    rows = [
        ("ToA within 1/4 level sample, >= 95% of pulses", f"{toa_good}/{total}",
         total > 0 and toa_good >= TOA_TARGET_FRACTION * total),
        ("S/N within 2% of the float reference", f"{snr_good}/{snr_checked}",
         snr_checked > 0 and snr_good == snr_checked),
        ("trigger within 4,096 clocks of the set's close", f"worst {worst} of {len(latencies)}",
         worst is not None and worst <= TRIGGER_LATENCY_LIMIT),
        ("reported with tau state 0 (no target)", f"{unscattered}/{reported}", "-"),
    ]
    report(bench.env.log, rows, misses)
    assert total >= max(40, LONG_PULSES), f"only {total} pulses were injected"
    assert all(met is not False for _, _, met in rows), "a target was missed: " + "; ".join(
        f"{target} ({measured})" for target, measured, met in rows if met is False)


@cocotb.test()
async def test_tau_lists(dut):
    """Scattered pulses on the tau grid at S/N 15 to 128: every list equals the model's, and the tau table of the
    block is printed."""
    count = max(TAU_PULSES, LONG_PULSES)
    await check_tau_lists(dut, Build.large(), 511, count, LONG_PULSES > 0, trials=4)


@cocotb.test()
async def test_tau_choice(dut):
    """The chosen tau is the injected one in every S/N band, taken on the model. The long run takes the pulses of
    test_tau_lists, and the short run 1,200 further pulses a band."""
    if LONG_PULSES:
        check_tau_choice(dut._log, Build.large(), 511, LONG_PULSES, True, trials=4)
    else:
        check_tau_choice(dut._log, Build.large(), 512, TAU_MODEL_PULSES, False, trials=4)


@cocotb.test()
async def test_trigger_latency_worst(dut):
    """Every active beam closes its set back to back with a full list, and every record is a trigger."""
    seed = 521
    bench = Bench(dut, seed=seed, ctx_latency=100, stream_pause=0.0, memory_ready=0.8, trigger_ready=1.0)
    await bench.start(beams=None, trials=1, ring_size=4096, thresholds={"TRIG": TRIGGER_ALL})
    build = bench.build
    traffic = Traffic(build, seed, beams=bench.beams, trials=1)
    rng = np.random.default_rng(seed)
    await bench.enable()

    # Level-0 pulses far enough apart to stay separate clusters and early enough not to be carried. A few more than
    # K make up for pulses that merge or are carried into the next set.
    spacing = build.block * 13 // (build.K * 32)

    def pulses(period, beam):
        if period == 0:
            return []
        index = traffic.period_index(period)
        return [Pulse(beam, 0, index, 2.5 * build.taps + spacing * number + float(rng.uniform(0.0, 1.0)), 0,
                      0, 0, float(rng.uniform(20.0, 40.0))) for number in range(build.K + 8)]

    periods = max(TRIGGER_PERIODS, LONG_PERIODS)
    await bench.run(traffic.periods(periods, pulses))
    counters = await bench.finish()

    # The block after a seed restarts its runs, so full lists are asked of the later periods only
    full_from = traffic.period_index(2)
    lists = [decode_header(records[0]) for records in bench.driver.lists]
    measured = [header for header in lists if not header["flush"] and header["index"] >= full_from]
    short = [header for header in measured if header["count"] < build.K]
    latencies = trigger_latencies(bench)
    late = [(latency, beam, index) for latency, beam, index in latencies if latency > TRIGGER_LATENCY_LIMIT]
    worst = max((latency for latency, _, _ in latencies), default=None)
    expected = sum(header["count"] for header in lists if not header["flush"])
    misses = [f"trigger {latency} clocks after the close of beam {beam} set {index}" for latency, beam, index in late]
    misses += [f"list of beam {header['beam']} set {header['index']} kept only {header['count']}" for header in short]
    rows = [
        ("trigger within 4,096 clocks, back-to-back full lists", f"worst {worst} of {len(latencies)}",
         worst is not None and not late),
        ("triggers sent and dropped", f"{counters['CNT_TRIG']} sent, {counters['CNT_TRIG_DROP']} dropped", "-"),
    ]
    report(bench.env.log, rows, misses)
    assert len(measured) >= bench.beams * (periods - 2), f"only {len(measured)} lists in the measured periods"
    assert not short, f"{len(short)} lists were not full"
    assert counters["CNT_TRIG_DROP"] == 0, f"{counters['CNT_TRIG_DROP']} triggers were dropped"
    assert len(latencies) == expected, f"{len(latencies)} triggers timed for {expected} records in lists"
    assert rows[0][2], f"{len(late)} triggers were later than {TRIGGER_LATENCY_LIMIT} clocks, worst {worst}"
