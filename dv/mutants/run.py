#!/usr/bin/env python3
"""Apply one mutant to a copy of the RTL and run the test that should catch it."""

import argparse
import os
import shutil
import subprocess
import sys
import time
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
        f"TEST_TIMEOUT={timeout}", "SIM_FIRST_ERROR=1",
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

# A miter's unbounded proof needs longer than a script of the equivalence passes
PROOFS = (
    (".sby", ["sby", "-f"], 900),
    (".ys", ["yosys", "-q", "-l", "proof.log", "-s"], 300),
)


def proof_job(row):
    """The row's proof (a SymbiYosys job or a script of the equivalence passes), its command and time limit."""
    for suffix, command, limit in PROOFS:
        job = EQUIV / f"{row['id']}{suffix}"
        if job.is_file():
            return job, command + [job.name], limit
    return None, None, None


def prove_equivalent(row, root, detail):
    """Prove a survivor equal to the unit, for a fault that no test can see."""
    job, command, limit = proof_job(row)
    stage = root / "equiv"
    if stage.exists():
        shutil.rmtree(stage)
    (stage / "include").mkdir(parents=True)
    (stage / "rtl").mkdir()
    module = Path(row["file"]).stem
    shutil.copy(row["file"], stage / "gold.v")
    mutant = (root / row["file"]).read_text().replace(f"module {module} (", f"module {module}_mutant (", 1)
    (stage / "mutant.v").write_text(mutant)
    for header in list(Path("rtl/include").glob("*.vh")) + list(Path("rtl/small").glob("*.vh")):
        shutil.copy(header, stage / "include" / header.name)
    # The unit's submodules and macro models, and the proofs' reduced builds
    shutil.copytree("rtl", stage / "rtl", dirs_exist_ok=True)
    for header in Path("dv/formal").glob("*_build.vh"):
        shutil.copy(header, stage / header.name)
    # A miter may serve several rows, so every one is staged beside the row's job
    shutil.copy(job, stage)
    for miter in list(EQUIV.glob("*.sv")) + list(EQUIV.glob("*.v")) + list(EQUIV.glob("*.txt")):
        shutil.copy(miter, stage / miter.name)
    start = time.time()
    with open(stage / "proof.out", "w") as handle:
        result = subprocess.run(["timeout", str(limit)] + command, cwd=stage,
                                stdout=handle, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    if result.returncode == 0:
        return True, f"proved equivalent by {job} in {seconds:.0f} s, after it {detail}"
    if result.returncode == 124:
        return False, f"{detail}, and its equivalence proof ran past {limit} s"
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
    if not killed and not problem and proof_job(row)[0]:
        killed, detail = prove_equivalent(row, Path(args.work) / row["id"], detail)
    waived = mutants.read_list(mutants.WAIVED)
    if not killed and row["id"] in waived:
        design = mutants.design_of(row["unit"])
        rows = mutants.waived_by_design(table)[design]
        if len(rows) > mutants.WAIVER_LIMIT:
            detail = (f"{detail}, and the waiver is refused, because the {design} has {len(rows)} waived rows "
                      f"({', '.join(rows)}) against the limit of {mutants.WAIVER_LIMIT}")
        else:
            with open(args.out, "w") as handle:
                handle.write(f"KNOWN\t{name}\twaived: {waived[row['id']]} ({detail})\n")
            print(f"  KNOWN {name}  (waived, {detail})")
            return 0
    status = "pass" if killed else "fail"
    return subprocess.run(
        RESULTS + ["record", "--name", name, "--status", status, "--detail", detail, "--out", args.out,
                   "--known", "dv/known_failures.txt"]
    ).returncode


if __name__ == "__main__":
    sys.exit(main())
