"""Time of arrival of the reference model for unscattered Gaussian pulses at S/N 12 to 49 in white noise."""

import os

import pytest

from mfb_model import Build
from mfb_model.arrival import TARGET, TOLERANCE, measure, miss_table, summary

# Runs of one beam, each a seed period, five periods of pulses and one period to close them. The normalizer's
# statistics are young in those periods, and the figure is better in later ones.
RUNS = {"small": 300, "large": 75}
PERIODS = 5
SCALE = int(os.environ.get("MFB_ARRIVAL_SCALE", "1"))


def print_figure(build, rows, lost):
    good, total, low, high = summary(rows)
    print(f"\n{build.name} build, model: ToA within {TOLERANCE:g} of a sample of the pulse's own level for {good} of "
          f"{total} pulses ({good / total:.1%}, 95% interval {low:.1%} to {high:.1%}, target {TARGET:.0%}); "
          f"{lost} clusters left out of their lists by top-K")
    print("  misses by pulse level, width (0 for FWHM 1, 1 for 1.41) and reporting level:")
    for (level, width, reported), count in sorted(miss_table(rows).items(), key=str):
        where = "not reported" if reported is None else f"reported at level {reported}"
        print(f"    level {level} width {width}, {where}: {count}")
    return good, total, low


class TargetMissed(AssertionError):
    pass


# Both builds miss the target (listed in the known failures). Only the figure's own exception is expected, so a
# crash or any other failed check still fails the run.
MISSES = pytest.mark.xfail(reason="members of another level win the cluster while the statistics are young",
                           raises=TargetMissed, strict=False)
BUILDS = [pytest.param(Build.small(), marks=MISSES), pytest.param(Build.large(), marks=MISSES)]


@pytest.mark.parametrize("build", BUILDS, ids=lambda build: build.name)
def test_arrival(build, capsys):
    rows, lost = measure(build, 41, SCALE * RUNS[build.name], PERIODS)
    with capsys.disabled():
        good, total, low = print_figure(build, rows, lost)
    assert total >= 3000
    if low < TARGET:
        raise TargetMissed(f"{good} of {total} pulses within {TOLERANCE:g} of a level sample, and the interval's "
                           f"lower end {low:.1%} is below {TARGET:.0%}")
