"""Plan generator against its definitions, both builds, over the supported band."""

import re
from fractions import Fraction
from pathlib import Path

import pytest

from mfb_fdmt_model import ROWS_CAP, FdmtBuild, make_plan, q16, scaled
from mfb_fdmt_model.plan import delay, row_sample_bound, stage2_windows

BUILDS = ("small", "large")


def tops(build):
    """Band tops from the widest supported band to the narrowest, and a few in between."""
    n = build.channels
    return sorted({build.f_min, build.f_min + 1, 3 * n - 7, 5 * n + 3, 17 * n, build.f_max - 1, build.f_max})


def plan_of(build, top):
    return make_plan(build.channels, build.trials, build.levels, build.block, top)


def delay_by_frequencies(top, channels, low, high):
    """D(a, b) as (f_a^-2 - f_b^-2) / (f_top^-2 - f_bottom^-2), f_e = top - e, with the signs of a delay."""
    f = lambda edge: Fraction(1, (top - edge) ** 2)
    return (f(high) - f(low)) / (f(channels) - f(0))


def test_q16_rounds_half_up():
    assert q16(Fraction(1, 2)) == 32768
    assert q16(Fraction(1, 1 << 17)) == 1
    assert q16(Fraction(1, (1 << 17) + 1)) == 0
    assert q16(Fraction(3, 1 << 17)) == 2
    assert q16(1) == 65536
    assert q16(0) == 0
    for num in range(1, 40):
        for den in range(num, 60):
            exact = Fraction(65536 * num, den)
            assert q16(Fraction(num, den)) == int(exact + Fraction(1, 2)) if exact.denominator != 1 else int(exact)


@pytest.mark.parametrize("name", BUILDS)
def test_delay_definition(name):
    build = FdmtBuild.named(name)
    n = build.channels
    for top in tops(build):
        assert delay(top, n, 0, n) == 1
        for low, mid, high in ((0, 1, 2), (3, n // 2, n - 1), (0, n - 8, n)):
            assert delay(top, n, low, mid) + delay(top, n, mid, high) == delay(top, n, low, high)
            assert delay(top, n, low, high) == delay_by_frequencies(top, n, low, high)


@pytest.mark.parametrize("name", BUILDS)
def test_tables_follow_their_definitions(name):
    build = FdmtBuild.named(name)
    n, k = build.channels, build.levels
    width = 1 << k
    for top in tops(build):
        plan = plan_of(build, top)

        # stage-2 ratios and level-K rows
        for s in range(build.subbands):
            assert plan.row_ratio[s] == q16(delay_by_frequencies(top, n, s * width, (s + 1) * width))
            assert plan.offset_ratio[s] == q16(delay_by_frequencies(top, n, 0, (s + 1) * width))
            assert plan.offset_ratio[s] >= plan.row_ratio[s]
            assert plan.rows[k][s] == (((build.trials - 1) * plan.row_ratio[s] + 32768) >> 16) + 1
        assert plan.offset_ratio[-1] == 65536

        # merge ratios and the row counts below them
        for m in range(k, 0, -1):
            span = 1 << m
            for s in range(n >> m):
                lower = delay_by_frequencies(top, n, s * span + span // 2, (s + 1) * span)
                whole = delay_by_frequencies(top, n, s * span, (s + 1) * span)
                assert plan.merge_ratio[m][s] == q16(lower / whole)
                last = plan.rows[m][s] - 1
                d_l = (last * plan.merge_ratio[m][s] + 32768) >> 16
                assert plan.rows[m - 1][2 * s + 1] == d_l + 1
                assert plan.rows[m - 1][2 * s] == last - d_l + 1

        # every operand inside its row count, every init count in range, every row inside 16 bits
        for m in range(1, k + 1):
            for s in range(n >> m):
                for j in range(plan.rows[m][s]):
                    lower, upper = plan.split(m, s, j)
                    assert lower < plan.rows[m - 1][2 * s + 1] and upper < plan.rows[m - 1][2 * s]
        assert all(1 <= count <= build.init_max for count in plan.init_rows)
        assert row_sample_bound(plan) < 1 << 16
        for d in range(build.trials):
            for s in range(build.subbands):
                assert plan.trial_row(s, d) < plan.rows[k][s]
                assert plan.trial_offset(s, d) >= plan.trial_row(s, d)
                assert plan.trial_offset(s, d) <= d


@pytest.mark.parametrize("name", BUILDS)
def test_totals_window_and_register_words(name):
    build = FdmtBuild.named(name)
    for top in tops(build):
        plan = plan_of(build, top)
        assert plan.totals == [sum(level) for level in plan.rows]
        assert plan.window <= build.cache_beats

        # windows by brute force over every trial's samples, on a few sub-bands of the large build
        for s in range(0, build.subbands, 1 if name == "small" else 21):
            beats = {}
            for d in range(build.trials):
                o = plan.trial_offset(s, d)
                beats.setdefault(plan.trial_row(s, d), set()).update(
                    (o + i) >> 3 for i in range(build.block))
            for j, used in beats.items():
                assert plan.windows[(s, j)] == max(used) - min(used) + 1
        assert plan.window == max(plan.windows.values())

        entries = plan.entries()
        assert entries[0] == plan.init_rows
        for m in range(1, build.levels + 1):
            assert [word & 0x1FFFF for word in entries[m]] == plan.merge_ratio[m]
            assert [word >> 17 for word in entries[m]] == plan.rows[m]
        assert entries[8] == plan.row_ratio and entries[9] == plan.offset_ratio


def test_fewer_active_trials_need_no_wider_windows():
    build = FdmtBuild.small()
    plan = plan_of(build, build.f_max)
    for active in (1, 5, build.trials):
        assert max(stage2_windows(plan, active).values()) <= plan.window


def test_small_plan_figures(capsys):
    build = FdmtBuild.small()
    with capsys.disabled():
        for top in (build.f_min, build.f_max):
            plan = plan_of(build, top)
            print(f"\nsmall build, F {top}: rows per level {plan.totals}, window {plan.window} beats, "
                  f"init rows {min(plan.init_rows)} to {max(plan.init_rows)}")


def build_file_caps(name):
    """Row capacities from the build's include file, lowest level first."""
    text = (Path(__file__).resolve().parents[4] / "rtl" / name / "mfb_fdmt_build.vh").read_text()
    fields = re.search(r"FDMT_ROWS_CAP\s*=\s*\{([^}]*)\}", text).group(1)
    return tuple(int(value) for value in reversed(re.findall(r"16'd(\d+)", fields)))


@pytest.mark.parametrize("name", BUILDS)
def test_model_capacities_follow_the_build(name):
    build = FdmtBuild.named(name)
    caps = ROWS_CAP[name]
    assert build_file_caps(name) == caps
    assert build.cache_beats == (144 if name == "large" else 40)

    # every plan of the supported band fits, at the band edges, a few tops between, and the worst one named
    worst = 2264 if name == "large" else 419
    for top in tops(build) + [worst]:
        totals = plan_of(build, top).totals
        assert all(total <= cap for total, cap in zip(totals, caps)), f"F {top}"
    assert caps == tuple(-(-total // 16) * 16 for total in plan_of(build, worst).totals)
