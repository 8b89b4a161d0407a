#!/usr/bin/env python3
"""Turn test results and check outcomes into summary lines, and report them."""

import argparse
import re
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

PASS = "PASS"
FAIL = "FAIL"
KNOWN = "KNOWN"
TIME = "TIME"


def read_known(path):
    known = {}
    if path and Path(path).is_file():
        for line in Path(path).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            known[words[0]] = words[1] if len(words) > 1 else ""
    return known


def known_reason(check, known):
    # An entry names exactly one case, and it covers that case on the simulator and on Verilator
    # (NAME.verilator.CASE is listed as NAME.CASE)
    for name in (check, check.replace(".verilator.", ".", 1)):
        if name in known:
            return known[name]
    return None


def parse_cases(results):
    tree = ElementTree.parse(results)
    cases = []
    for case in tree.getroot().iter("testcase"):
        name = case.get("name", "?")
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            cases.append((name, False, failure.get("message", "failed").splitlines()[0:1]))
        elif case.find("skipped") is not None:
            cases.append((name, False, ["skipped, so it did not run"]))
        else:
            cases.append((name, True, []))
    return cases


def tidy(detail):
    detail = " ".join(detail.split())
    return detail if len(detail) <= 160 else detail[:157] + "..."


def write_lines(out, rows, append):
    Path(out).parent.mkdir(parents=True, exist_ok=True)
    with open(out, "a" if append else "w") as handle:
        for status, check, detail in rows:
            handle.write(f"{status}\t{check}\t{detail}\n")

        # The entry's recipe writes its start time beside its summary file
        start = Path(out).with_suffix(".start")
        if start.is_file():
            seconds = time.time() - float(start.read_text().split()[0])
            handle.write(f"{TIME}\t{Path(out).stem}\t{seconds:.0f}\n")


def show(rows):
    for status, check, detail in rows:
        print(f"  {status:5} {check}" + (f"  ({detail})" if detail else ""))


def show_tail(log, count):
    if Path(log).is_file():
        for line in Path(log).read_text(errors="replace").splitlines()[-count:]:
            print(f"    | {line}")


def tests_started(log):
    """Whether cocotb began running the test cases of a simulation."""
    return bool(log) and Path(log).is_file() and "cocotb.regression" in Path(log).read_text(errors="replace")


def command_check(args):
    known = read_known(args.known)
    outcomes = []
    results = Path(args.results)
    run = f"{args.name}.{args.case}" if args.case else args.name

    # A known-failure entry covers only a case that ran to its end and failed its own check. A crash, a
    # time-out or a checker's assertion is recorded against the run, and no entry covers it.
    if not results.is_file() and args.exit == 124:
        outcomes.append((run, False, "ran past the time limit", False))
    elif not results.is_file() and args.exit == 1 and tests_started(args.log):
        # A run told to end at its first failed assertion can stop before cocotb writes its results
        outcomes.append((run, False, f"ended at a failed assertion before its results were written, see {args.log}",
                         False))
    elif not results.is_file():
        outcomes.append((run, False, "no results file, so the simulation did not build or start", False))
    else:
        try:
            cases = parse_cases(results)
        except ElementTree.ParseError as error:
            cases = None
            outcomes.append((run, False, f"results file unreadable: {error}", False))
        if cases is not None and not cases:
            outcomes.append((run, False, "no test case ran", False))
        for case, passed, message in cases or []:
            outcomes.append((f"{args.name}.{case}", passed, message[0] if message else "", True))

    # Assertion failures in bound checkers end the run with a nonzero status
    # but leave the cocotb case that was running marked as passed.
    if results.is_file():
        if args.exit == 0:
            outcomes.append((f"{run}.simulator", True, "", False))
        else:
            outcomes.append((f"{run}.simulator", False, f"exit status {args.exit}, see {args.log}", False))

    rows = []
    for check, passed, detail, listable in outcomes:
        reason = known_reason(check, known) if listable else None
        if passed:
            rows.append((PASS, check, "listed as known failure, now passes" if reason is not None else ""))
        elif reason is not None:
            rows.append((KNOWN, check, reason))
        else:
            rows.append((FAIL, check, tidy(detail)))

    write_lines(args.out, rows, args.append)
    show(rows)
    if not results.is_file() and args.log:
        show_tail(args.log, 12)
    return 1 if any(status == FAIL for status, _, _ in rows) else 0


def command_record(args):
    status = PASS if args.status == "pass" else FAIL
    detail = args.detail or ""
    if status == FAIL and args.log and not detail:
        detail = f"see {args.log}"
    reason = known_reason(args.name, read_known(args.known)) if args.known else None
    if status == FAIL and reason is not None:
        status, detail = KNOWN, f"{detail}; {reason}" if detail else reason
    elif reason is not None:
        detail = f"{detail}; listed as known failure, now passes" if detail else "listed as known failure, now passes"
    rows = [(status, args.name, detail)]
    write_lines(args.out, rows, args.append)
    show(rows)
    if status == FAIL and args.log:
        show_tail(args.log, args.tail)
    return 1 if status == FAIL else 0


def read_cover_points(path):
    """Cover property name -> hits, from one Verilator coverage data file."""
    hits = {}
    for line in Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        keys, count = line[3:].rsplit("' ", 1)
        fields = dict(field.split("\x02", 1) for field in keys.split("\x01") if "\x02" in field)
        if fields.get("t") == "user":
            # A parameterized checker's module name carries a suffix such as __K13
            module = re.sub(r"__\w+$", "", fields.get("page", "").replace("v_user/", ""))
            name = module + "." + fields.get("o", "")
            hits[name] = hits.get(name, 0) + int(count)
    return hits


def command_covers(args):
    plan = read_known(args.plan)
    runs = {}
    for data in args.data:
        # build/tests/<entry>/verilator/coverage.dat
        runs[Path(data).parent.parent.name] = read_cover_points(data)

    rows = [] if plan else [(FAIL, "cover", f"{args.plan} lists no cover point")]
    for point, meaning in plan.items():
        entries = sorted(entry for entry, hits in runs.items() if hits.get(point))
        total = sum(hits.get(point, 0) for hits in runs.values())
        if point.startswith("none."):
            rows.append((FAIL, f"cover.{point[5:]}", f"{meaning}: no cover property measures it"))
        elif not any(point in hits for hits in runs.values()):
            rows.append((FAIL, f"cover.{point}", f"{meaning}: not in the coverage data"))
        elif total == 0:
            rows.append((FAIL, f"cover.{point}", f"{meaning}: no test hits it"))
        else:
            shown = ", ".join(entries[:3]) + (f" and {len(entries) - 3} more" if len(entries) > 3 else "")
            rows.append((PASS, f"cover.{point}", f"{total} hits in {shown}"))

    # Cover properties of the unit checkers that the plan does not name are reported only
    others = sorted({point for hits in runs.values() for point in hits} - set(plan))
    for point in others:
        total = sum(hits.get(point, 0) for hits in runs.values())
        print(f"  {'hit' if total else 'not hit':7} {point} ({total}), outside the test plan")

    # A point that no test hits yet is listed with the known failures, like a failing test
    known = read_known(args.known)
    for index, (status, check, detail) in enumerate(rows):
        reason = known_reason(check, known)
        if reason is not None:
            rows[index] = (KNOWN, check, f"{detail.split(':')[0]}: {reason}") if status == FAIL else \
                (PASS, check, "listed as known failure, now passes")

    write_lines(args.out, rows, False)
    show(rows)
    return 1 if any(status == FAIL for status, _, _ in rows) else 0


def show_times(times):
    """Wall time of every entry, longest first, and what they add up to."""
    if not times:
        return
    print("Wall time per entry, longest first")
    for entry, seconds in sorted(times.items(), key=lambda item: -item[1]):
        print(f"  {seconds // 60:4d}:{seconds % 60:02d}  {entry}")
    total = sum(times.values())
    print(f"  {total // 60:4d}:{total % 60:02d}  all entries together (minutes:seconds)")


MUTANT_ROW = re.compile(r"^mutant\.(m\d+)\.\w+$")


def mutant_outcome(status, detail):
    """Outcome of one mutant entry from its summary line, or None if the line says none."""
    if status == PASS and detail.startswith("killed by"):
        return "killed"
    if status == PASS and detail.startswith("proved equivalent"):
        return "proved"
    if status == KNOWN and detail.startswith("waived:"):
        return "waived"
    if status == KNOWN:
        return "known survivors"
    if status == FAIL:
        return "failed"
    return None


def mutant_counts(rows):
    """Count lines over the whole mutant table and per design, and FAIL rows for what is missing."""
    sys.path.insert(0, str(Path(__file__).resolve().parent / "mutants"))
    import mutants

    table = mutants.read_table()
    enabled = mutants.read_list(mutants.ENABLED)
    seen = {}
    reported = set()
    for status, check, detail in rows:
        match = MUTANT_ROW.match(check)
        if match:
            seen[match.group(1)] = (status, detail)
        if status == FAIL and check.startswith("mutant-"):
            reported.add(check[len("mutant-"):])

    kinds = ["killed", "proved", "waived", "known survivors", "failed"]
    designs = list(dict.fromkeys(mutants.DESIGNS.values()))
    counts = {design: dict.fromkeys(kinds + ["rows", "not enabled"], 0) for design in [None] + designs}
    problems = []
    for row in table:
        design = mutants.design_of(row["unit"])
        if row["unit"] not in enabled:
            outcome = "not enabled"
        elif row["id"] not in seen:
            # An entry whose summary file is missing has already failed in the report
            outcome = "failed"
            if row["id"] not in reported:
                problems.append((FAIL, f"mutant.{row['id']}.{row['unit']}", "no outcome in this run"))
        else:
            outcome = mutant_outcome(*seen[row["id"]])
            if outcome is None:
                outcome = "failed"
                problems.append((FAIL, f"mutant.{row['id']}.{row['unit']}",
                                 f"outcome not understood: {seen[row['id']][1]}"))
        for key in (None, design):
            counts[key]["rows"] += 1
            counts[key][outcome] += 1

    for design, ids in mutants.waived_by_design(table).items():
        if len(ids) > mutants.WAIVER_LIMIT:
            problems.append((FAIL, "mutants.waivers", f"the {design} has {len(ids)} waived rows ({', '.join(ids)}) "
                             f"against the limit of {mutants.WAIVER_LIMIT}"))

    def line(count):
        text = f"{count['rows']} rows, " + ", ".join(f"{count[kind]} {kind}" for kind in kinds)
        return text + (f", {count['not enabled']} not enabled" if count["not enabled"] else "")

    lines = [f"mutants: {line(counts[None])}"]
    lines += [f"mutants of the {design}: {line(counts[design])}" for design in designs]
    return lines, problems


def command_report(args):
    rows = []
    times = {}
    for name in args.files:
        path = Path(name)
        if not path.is_file():
            rows.append((FAIL, path.stem, "produced no outcome"))
            continue
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 3 and fields[0] == TIME and fields[2].isdigit():
                times[fields[1]] = max(times.get(fields[1], 0), int(fields[2]))
            elif len(fields) == 3 and fields[0] in (PASS, FAIL, KNOWN):
                rows.append(tuple(fields))
            elif line.strip():
                rows.append((FAIL, path.stem, f"unreadable summary line: {line}"))

    counts = []
    if args.mutants:
        counts, problems = mutant_counts(rows)
        rows += problems

    show_times(times)
    print("Summary")
    show(rows)
    for line in counts:
        print(line)
    passed = sum(1 for row in rows if row[0] == PASS)
    failed = sum(1 for row in rows if row[0] == FAIL)
    known = sum(1 for row in rows if row[0] == KNOWN)
    if not rows:
        failed += 1
        print("  FAIL  nothing ran")
    if known:
        print(f"{known} known failures or waived mutants, counted in neither total")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    check = commands.add_parser("check", help="read one cocotb results file")
    check.add_argument("--name", required=True)
    check.add_argument("--case", default="", help="the one cocotb test that the run was given")
    check.add_argument("--results", required=True)
    check.add_argument("--exit", type=int, required=True, help="simulator exit status")
    check.add_argument("--log", default="")
    check.add_argument("--known", default="dv/known_failures.txt")
    check.add_argument("--out", required=True)
    check.add_argument("--append", action="store_true")

    record = commands.add_parser("record", help="record the outcome of one check")
    record.add_argument("--name", required=True)
    record.add_argument("--status", choices=["pass", "fail"], required=True)
    record.add_argument("--detail", default="")
    record.add_argument("--log", default="")
    record.add_argument("--tail", type=int, default=20)
    record.add_argument("--out", required=True)
    record.add_argument("--append", action="store_true")
    record.add_argument("--known", default="", help="known failures, for a check that may be listed there")

    covers = commands.add_parser("covers", help="hits of the test plan's cover points")
    covers.add_argument("--plan", required=True, help="cover point, then what it stands for")
    covers.add_argument("--known", default="dv/known_failures.txt")
    covers.add_argument("--out", required=True)
    covers.add_argument("data", nargs="*", help="coverage data of every Verilator run")

    report = commands.add_parser("report", help="print summary files and the totals")
    report.add_argument("--mutants", action="store_true", help="count the mutant table's outcomes")
    report.add_argument("files", nargs="*")

    args = parser.parse_args()
    handlers = {
        "check": command_check, "record": command_record, "covers": command_covers, "report": command_report,
    }
    sys.exit(handlers[args.command](args))


if __name__ == "__main__":
    main()
