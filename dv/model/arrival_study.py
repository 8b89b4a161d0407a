#!/usr/bin/env python3
"""Best-member rules of the clustering against the time-of-arrival target, on the pulses of test_arrival."""

import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mfb_model import Build  # noqa: E402
from mfb_model import arrival, cluster  # noqa: E402

SEED = 41
RUNS = {"small": 300, "large": 75}
PERIODS = 5
TRIG = 20.0
SNR_ONE = 256


def plain(member):
    return -member.snr


def level_offset(step):
    """Each level coarser costs step S/N, so a coarser member wins only by more than that."""
    return lambda member: -(member.snr - member.level * int(step * SNR_ONE))


def level_share(shift):
    """Each level coarser costs snr >> shift, about 1 / 2^shift of the member's own S/N."""
    return lambda member: -(member.snr - member.level * (member.snr >> shift))


def scattered_offset(level_step, scattered_step):
    """A level coarser costs level_step S/N and a scattered template scattered_step."""
    return lambda member: -(member.snr - member.level * int(level_step * SNR_ONE)
                            - int(member.template > 1) * int(scattered_step * SNR_ONE))


RULES = [("highest S/N (as specified)", plain)]
RULES += [(f"coarser level costs {step:g} S/N a level", level_offset(step)) for step in (1.0, 2.0, 3.0)]
RULES += [(f"coarser level costs S/N / {1 << shift} a level", level_share(shift)) for shift in (4, 3)]
RULES += [(f"level costs {level:g}, scattered template {scattered:g} S/N", scattered_offset(level, scattered))
          for level, scattered in ((0, 2), (0, 4), (1, 2), (2, 2), (2, 4))]


def run(job):
    name, number, levels, late = job
    score = RULES[number][1]
    # The rule replaces the first term of the best member's order, and the tie-breaks stay
    cluster.Member.key = property(lambda member: (score(member), member.toa, member.trial, member.level,
                                                  member.template))
    build = Build.small() if name == "small" else Build.large()
    if levels is not None:
        arrival.pulse_levels = lambda _build: levels
    if late:
        # Runs four times as long, counting only the pulses of their second half
        rows, lost = arrival.measure(build, SEED, RUNS[name] // 4, 4 * PERIODS)
        rows = [row for row in rows if row[0].period > 2 * PERIODS]
    else:
        rows, lost = arrival.measure(build, SEED, RUNS[name], PERIODS)
    good, total, low, high = arrival.summary(rows)
    triggered = sum(1 for _, candidate, _ in rows if candidate is not None and candidate["snr"] / SNR_ONE > TRIG)
    coarser = sum(1 for item, candidate, _ in rows if candidate is not None and candidate["level"] > item.level)
    return name, number, levels, late, good, total, low, high, triggered, coarser, lost


def main():
    top = {"small": Build.small().levels - 1, "large": Build.large().levels - 1}
    names = ("small", "large")
    jobs = [(name, number, None, False) for number in range(len(RULES)) for name in names]
    # Pulses at the top level only, which no finer level fits
    jobs += [(name, number, [top[name]], False) for number in range(len(RULES)) for name in names]
    # Pulses long after the seed, under the specified order and the best single charge
    jobs += [(name, number, None, True) for number in (0, 2) for name in names]
    if "--late" in sys.argv:
        jobs = [job for job in jobs if job[3]]
    print(f"ToA within {arrival.TOLERANCE:g} of a sample of the pulse's own level, target {arrival.TARGET:.0%} with "
          f"the 95% interval's lower end at or above it; triggered counts matched clusters above S/N {TRIG:g}")
    with ProcessPoolExecutor(max_workers=2) as pool:
        for name, number, levels, late, good, total, low, high, triggered, coarser, lost in pool.map(run, jobs):
            pulses = "levels below the top" if levels is None else f"level {levels[0]} only"
            pulses += ", periods 11 to 20" if late else ""
            print(f"{name:5} {pulses:36} {RULES[number][0]:42} {good:5}/{total:<5} {good / total:6.1%} "
                  f"[{low:6.1%}, {high:6.1%}]  coarser {coarser:4}  triggered {triggered:5}  lost {lost}", flush=True)


if __name__ == "__main__":
    main()
