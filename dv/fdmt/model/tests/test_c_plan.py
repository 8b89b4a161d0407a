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


def c_plan(binary, build, top):
    """Tables, totals and window printed by the C generator: lines 'entry TABLE INDEX VALUE', 'rows LEVEL TOTAL'
    and 'window BEATS'."""
    result = subprocess.run([str(binary), str(build.channels), str(build.trials), str(build.levels),
                             str(build.block), str(top)], check=True, capture_output=True, text=True)
    tables = {}
    totals = {}
    window = None
    for line in result.stdout.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "entry":
            table, index, value = (int(word, 0) for word in words[1:4])
            tables.setdefault(table, {})[index] = value
        elif words[0] == "rows":
            totals[int(words[1], 0)] = int(words[2], 0)
        elif words[0] == "window":
            window = int(words[1], 0)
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
