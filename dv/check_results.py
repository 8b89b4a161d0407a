#!/usr/bin/env python3
"""Turn test results and check outcomes into summary lines, and report them."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

PASS = "PASS"
FAIL = "FAIL"
KNOWN = "KNOWN"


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
    # An entry names a registered test, one of its cases, or its Verilator run
    names = {check, check.replace(".verilator", "")}
    for entry, reason in known.items():
        for name in names:
            if name == entry or name.startswith(entry + "."):
                return reason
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


def show(rows):
    for status, check, detail in rows:
        print(f"  {status:5} {check}" + (f"  ({detail})" if detail else ""))


def show_tail(log, count):
    if Path(log).is_file():
        for line in Path(log).read_text(errors="replace").splitlines()[-count:]:
            print(f"    | {line}")


def command_check(args):
    known = read_known(args.known)
    outcomes = []
    results = Path(args.results)

    if not results.is_file() and args.exit == 124:
        outcomes.append((args.name, False, "ran past the time limit"))
    elif not results.is_file():
        outcomes.append((args.name, False, "no results file, so the simulation did not build or start"))
    else:
        try:
            cases = parse_cases(results)
        except ElementTree.ParseError as error:
            cases = None
            outcomes.append((args.name, False, f"results file unreadable: {error}"))
        if cases is not None and not cases:
            outcomes.append((args.name, False, "no test case ran"))
        for case, passed, message in cases or []:
            outcomes.append((f"{args.name}.{case}", passed, message[0] if message else ""))

    # Assertion failures in bound checkers end the run with a nonzero status
    # but leave the cocotb case that was running marked as passed.
    if results.is_file():
        if args.exit == 0:
            outcomes.append((f"{args.name}.simulator", True, ""))
        else:
            outcomes.append(
                (f"{args.name}.simulator", False, f"exit status {args.exit}, see {args.log}")
            )

    rows = []
    for check, passed, detail in outcomes:
        reason = known_reason(check, known)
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
    rows = [(status, args.name, detail)]
    write_lines(args.out, rows, args.append)
    show(rows)
    if status == FAIL and args.log:
        show_tail(args.log, args.tail)
    return 1 if status == FAIL else 0


def command_report(args):
    rows = []
    for name in args.files:
        path = Path(name)
        if not path.is_file():
            rows.append((FAIL, path.stem, "produced no outcome"))
            continue
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 3:
                rows.append(tuple(fields))
            elif line.strip():
                rows.append((FAIL, path.stem, f"unreadable summary line: {line}"))

    print("Summary")
    show(rows)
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

    report = commands.add_parser("report", help="print summary files and the totals")
    report.add_argument("files", nargs="*")

    args = parser.parse_args()
    handlers = {"check": command_check, "record": command_record, "report": command_report}
    sys.exit(handlers[args.command](args))


if __name__ == "__main__":
    main()
