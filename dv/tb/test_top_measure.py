"""Measurements against the requirements' targets: time of arrival, S/N, tau choice and trigger latency."""

import cocotb
from mfb_model import decode_candidate, decode_header, reference
from mfb_model.templates import level_sums

from mfb_bench import Bench
from mfb_stimulus import Traffic

TOA_TARGET_FRACTION = 0.95
TOA_TOLERANCE_LEVEL_SAMPLES = 0.25
SNR_TOLERANCE = 0.02
TAU_TARGET_FRACTION = 0.90
TAU_MIN_SNR = 15.0
TRIGGER_LATENCY_LIMIT = 4096
MEASURE_TRIALS = 8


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
            lists_by_record[(record & ((1 << 64) - 1), (record >> 64) & ((1 << 64) - 1))] = header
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
    log.info("%-48s %-22s %s", "target", "measured", "result")
    for target, measured, met in rows:
        log.info("%-48s %-22s %s", target, measured, "met" if met else "MISSED")
    if misses:
        log.info("misses:")
        for line in misses:
            log.info("  %s", line)


async def run_pulses(dut, seed, tau_states, snr_range):
    """One beam of eight trials. The large build keeps 16 clusters a list, so it takes more pulses a set."""
    bench = Bench(dut, seed=seed, trace=True, trigger_ready=1.0)
    await bench.start(beams=1, trials=MEASURE_TRIALS)
    build = bench.build
    periods, per_set = (7, 8) if build.name == "large" else (16, 3)
    if tau_states == "scattered":
        tau_states = list(range(1, len(build.taus)))
    traffic = Traffic(build, seed, beams=1, trials=MEASURE_TRIALS)
    await bench.enable()
    blocks = []
    for period in range(periods):
        pulses = traffic.random_pulses(period, 0, per_set, snr_range=snr_range,
                                       tau_states=tau_states) if period else []
        blocks += traffic.block_set(period, 0, pulses)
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
    rows = [
        ("ToA within 1/4 level sample, >= 95% of pulses", f"{toa_good}/{total}",
         total > 0 and toa_good >= TOA_TARGET_FRACTION * total),
        ("S/N within 2% of the float reference", f"{snr_good}/{snr_checked}",
         snr_checked > 0 and snr_good == snr_checked),
        ("trigger within 4,096 clocks of the set's close", f"worst {worst} of {len(latencies)}",
         worst is not None and worst <= TRIGGER_LATENCY_LIMIT),
    ]
    report(bench.env.log, rows, misses)
    assert total >= 40, f"only {total} pulses were injected"
    assert all(met for _, _, met in rows), "a target was missed: " + "; ".join(
        f"{target} ({measured})" for target, measured, met in rows if not met)


@cocotb.test()
async def test_tau_choice(dut):
    """Scattered pulses on the tau grid at S/N 15 or more: the chosen tau state is the injected one."""
    bench, traffic = await run_pulses(dut, 511, "scattered", (TAU_MIN_SNR, 50.0))
    build = bench.build
    candidates = candidates_of(bench)
    misses = []
    good = 0
    total = 0
    for pulse in traffic.pulses:
        if pulse.tau_state == 0:
            continue
        total += 1
        found = match(pulse, candidates, build)
        label = (f"beam {pulse.beam} trial {pulse.trial} arrival {pulse.arrival:.3f} level {pulse.level} "
                 f"width {pulse.width} tau state {pulse.tau_state} S/N {pulse.snr:.1f}")
        # Tau states count in samples of their own level, so compare tau in raw samples
        injected = pulse.level + build.tau_log2(pulse.tau_state)
        if found is None:
            misses.append(f"not reported: {label}")
        elif found["tau_state"] and found["level"] + build.tau_log2(found["tau_state"]) == injected:
            good += 1
        else:
            misses.append(f"tau state {found['tau_state']} at level {found['level']} (tau8 {found['tau8']}): "
                          f"{label}")
    rows = [("tau chosen right, >= 90% of scattered pulses", f"{good}/{total}",
             total > 0 and good >= TAU_TARGET_FRACTION * total)]
    report(bench.env.log, rows, misses)
    assert total >= 20, f"only {total} scattered pulses were injected"
    assert rows[0][2], f"tau target missed: {good} of {total}"
