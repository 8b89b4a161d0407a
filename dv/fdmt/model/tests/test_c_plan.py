"""The C plan generator beside the register header against the model's, both builds."""

import shutil
import subprocess
from pathlib import Path

import pytest

from mfb_fdmt_model import FdmtBuild, make_plan

ROOT = Path(__file__).resolve().parents[4]
SOURCE = ROOT / "sw" / "mfb_fdmt_plan.c"


@pytest.fixture(scope="module")
def generator(tmp_path_factory):
    assert SOURCE.is_file(), f"{SOURCE.relative_to(ROOT)} is missing"
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler"
    binary = tmp_path_factory.mktemp("plan") / "mfb_fdmt_plan"
    subprocess.run([compiler, "-std=c99", "-O2", "-Wall", "-Werror", "-I", str(ROOT / "sw"), "-o", str(binary),
                    str(SOURCE)], check=True, capture_output=True, text=True)
    return binary


def c_plan(binary, build, top, trials=None):
    """Tables, totals and window that the C generator prints, one item a line."""
    result = subprocess.run([str(binary), str(build.channels), str(trials or build.trials), str(build.levels),
                             str(build.block), str(top)], check=True, capture_output=True, text=True)
    tables = {}
    totals = {}
    window = None
    for line in result.stdout.splitlines():
        words = line.split()
        if not words:
            continue
        numbers = [int(word) for word in words[1:]]
        if words[0] == "init":
            tables.setdefault(0, {})[numbers[0]] = numbers[1]
        elif words[0] == "merge":
            m, s, ratio, rows = numbers
            tables.setdefault(m, {})[s] = ratio | rows << 17
        elif words[0] == "row":
            tables.setdefault(8, {})[numbers[0]] = numbers[1]
        elif words[0] == "offset":
            tables.setdefault(9, {})[numbers[0]] = numbers[1]
        elif words[0] == "rows":
            totals[numbers[0]] = numbers[1]
        elif words[0] == "window":
            window = numbers[0]
        else:
            assert words[0] == "plan", f"unknown line {line!r}"
    return {table: [entries[i] for i in sorted(entries)] for table, entries in tables.items()}, totals, window


@pytest.mark.parametrize("name", ["small", "large"])
def test_c_generator_matches_model(generator, name):
    build = FdmtBuild.named(name)
    n = build.channels
    for top in (build.f_min, build.f_min + 1, 3 * n + 5, 10 * n, 37 * n + 11, build.f_max):
        plan = make_plan(n, build.trials, build.levels, build.block, top)
        tables, totals, window = c_plan(generator, build, top)
        assert tables == plan.entries(), f"F {top}: tables differ"
        assert totals == dict(enumerate(plan.totals)), f"F {top}: row totals differ"
        assert window == plan.window, f"F {top}: window differs"


@pytest.mark.parametrize("name", ["small", "large"])
def test_c_generator_matches_model_for_fewer_trials(generator, name):
    build = FdmtBuild.named(name)
    for trials in (1, 5, build.trials // 2 + 3):
        for top in (build.f_min, 11 * build.channels + 1, build.f_max):
            plan = make_plan(build.channels, trials, build.levels, build.block, top)
            tables, totals, window = c_plan(generator, build, top, trials)
            assert (tables, totals, window) == (plan.entries(), dict(enumerate(plan.totals)), plan.window), \
                f"{trials} trials, F {top}"
