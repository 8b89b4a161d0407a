#!/usr/bin/env python3
"""Apply one mutant to a copy of the RTL and run the test that should catch it."""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants  # noqa: E402

RESULTS = [sys.executable, "dv/check_results.py"]


def prepare(row, root):
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    shutil.copytree("rtl", root / "rtl")
    for name in ("dv", "tools", "Makefile"):
        os.symlink(Path(name).resolve(), root / name)

    path = root / row["file"]
    lines = path.read_text().splitlines()
    index = mutants.locate(lines, row)
    if index is None:
        return f"line gone from {row['file']}"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines) + "\n")
    return None


def judge(row, root, timeout):
    command = [
        "timeout", str(timeout + 60), "make", "--no-print-directory", "-C", str(root),
        f"sim-{row['test']}", "BUILD=build", "SUMMARY=build/summary",
        f"TEST_TIMEOUT={timeout}",
    ]
    log = root / "run.log"
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode == 124:
        return False, f"survived: {row['test']} ran past {timeout} s"

    summary = root / "build" / "summary" / f"sim-{row['test']}.tsv"
    rows = [line.split("\t") for line in summary.read_text().splitlines()] if summary.is_file() else []
    if any("time limit" in fields[-1] for fields in rows):
        return False, f"survived: {row['test']} ran past {timeout} s"
    if not rows or any("no results file" in fields[-1] for fields in rows):
        return False, "does not build, so the row leaves the table"
    failed = [fields[1] for fields in rows if fields[0] == "FAIL"]
    if failed:
        return True, f"killed by {', '.join(failed[:3])}"
    return False, f"survived {row['test']}"


EQUIV = Path("dv/mutants/equiv")


def prove_equivalent(row, root, detail):
    """Prove a survivor equal to the unit with a miter from reset, for a fault no test can see."""
    stage = root / "equiv"
    if stage.exists():
        shutil.rmtree(stage)
    (stage / "include").mkdir(parents=True)
    module = Path(row["file"]).stem
    shutil.copy(row["file"], stage / "gold.v")
    mutant = (root / row["file"]).read_text().replace(f"module {module} (", f"module {module}_mutant (", 1)
    (stage / "mutant.v").write_text(mutant)
    for header in list(Path("rtl/include").glob("*.vh")) + list(Path("rtl/small").glob("*.vh")):
        shutil.copy(header, stage / "include" / header.name)
    # A miter may serve several rows, so every one is staged beside the row's job
    shutil.copy(EQUIV / f"{row['id']}.sby", stage)
    for miter in EQUIV.glob("*.sv"):
        shutil.copy(miter, stage / miter.name)
    with open(stage / "sby.log", "w") as handle:
        result = subprocess.run(["timeout", "900", "sby", "-f", f"{row['id']}.sby"], cwd=stage,
                                stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode == 0:
        return True, f"{detail}, proved equivalent by {EQUIV / row['id']}.sby"
    return False, f"{detail}, and its equivalence proof did not pass (exit {result.returncode})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id")
    parser.add_argument("--out")
    parser.add_argument("--list-enabled", action="store_true")
    parser.add_argument("--timeout", type=float, default=float(os.environ.get("MUTANT_TIMEOUT", "900")))
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    table = mutants.read_table()
    if args.list_enabled:
        enabled = mutants.read_list(mutants.ENABLED)
        print(" ".join(row["id"] for row in table if row["unit"] in enabled))
        return 0

    rows = [row for row in table if row["id"] == args.id]
    if not rows:
        sys.exit(f"no mutant {args.id} in {mutants.TABLE}")
    row = rows[0]
    print(f"mutant {row['id']} ({row['unit']}, {row['file']}:{row['line']}, {row['operator']})")

    problem = prepare(row, Path(args.work) / row["id"])
    if problem:
        killed, detail = False, problem
    else:
        killed, detail = judge(row, Path(args.work) / row["id"], args.timeout)

    name = f"mutant.{row['id']}.{row['unit']}"
    if not killed and not problem and (EQUIV / f"{row['id']}.sby").is_file():
        killed, detail = prove_equivalent(row, Path(args.work) / row["id"], detail)
    waived = mutants.read_list(mutants.WAIVED)
    if not killed and row["id"] in waived:
        with open(args.out, "w") as handle:
            handle.write(f"KNOWN\t{name}\t{detail}, waived: {waived[row['id']]}\n")
        print(f"  KNOWN {name}  ({detail}, waived)")
        return 0
    status = "pass" if killed else "fail"
    return subprocess.run(
        RESULTS + ["record", "--name", name, "--status", status, "--detail", detail, "--out", args.out,
                   "--known", "dv/known_failures.txt"]
    ).returncode


if __name__ == "__main__":
    sys.exit(main())
