#!/usr/bin/env python3
"""Choose the cases that run on Verilator from the coverage data of every case."""

import argparse
import fnmatch
import re
import sys
from pathlib import Path


def read_exclusions(path):
    files, lines = set(), set()
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        name, _, number = line.split()[0].partition(":")
        if number:
            lines.add((name, number))
        else:
            files.add(name)
    return files, lines


def read_plan(path):
    points = set()
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            points.add(line.split()[0])
    return points


def read_points(path, rtl, exclusions, plan):
    """Points that a run hit, counted as the coverage checks count them."""
    excluded_files, excluded_lines = exclusions
    hit = set()
    for line in Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        keys, count = line[3:].rsplit("' ", 1)
        if int(count) == 0:
            continue
        fields = dict(field.split("\x02", 1) for field in keys.split("\x01") if "\x02" in field)
        kind = fields.get("t")
        name = fields.get("f", "")

        # Lines and branches of the RTL, one point per instance
        if kind in ("line", "branch"):
            if name in rtl and name not in excluded_files and (name, fields.get("l")) not in excluded_lines:
                hit.add((kind,) + tuple(sorted(fields.items())))

        # Plan cover points, summed over instances
        elif kind == "user":
            module = re.sub(r"__\w+$", "", fields.get("page", "").replace("v_user/", ""))
            point = module + "." + fields.get("o", "")
            if point in plan:
                hit.add(("cover", point))
    return hit


def entry_of(path):
    # build/tests/<entry>/verilator/coverage.dat
    return Path(path).parent.parent.name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--rtl", nargs="+", required=True, help="RTL files that the checks count")
    parser.add_argument("--keep", action="append", default=[], help="entries kept whatever they add (pattern)")
    parser.add_argument("--seconds", action="append", default=[], help="ENTRY=SECONDS, wall time of a run")
    parser.add_argument("data", nargs="+", help="coverage data of every run")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    plan = read_plan(args.plan)
    rtl = set(args.rtl)
    seconds = {}
    for pair in args.seconds:
        entry, _, value = pair.partition("=")
        seconds[entry] = float(value)

    # Every run must have data and a time, or the choice would rest on a guess
    runs = {}
    missing = []
    for path in args.data:
        entry = entry_of(path)
        if not Path(path).is_file() or Path(path).stat().st_size == 0:
            missing.append(f"no coverage data from {entry}")
        elif entry not in seconds:
            missing.append(f"no wall time for {entry}")
        else:
            runs[entry] = read_points(path, rtl, exclusions, plan)
    if missing or not runs:
        print("\n".join(missing) or "no runs given", file=sys.stderr)
        return 1

    kept = sorted(entry for entry in runs if any(fnmatch.fnmatchcase(entry, pattern) for pattern in args.keep))
    candidates = sorted(set(runs) - set(kept))
    every = set().union(*runs.values())
    covered = set().union(*(runs[entry] for entry in kept)) if kept else set()

    # Greedy cover, most new points per second first
    chosen = []
    while True:
        best, best_gain = None, 0
        for entry in candidates:
            if entry in chosen:
                continue
            gain = len(runs[entry] - covered)
            if gain and (best is None or gain / seconds[entry] > best_gain / seconds[best]):
                best, best_gain = entry, gain
        if best is None:
            break
        chosen.append(best)
        covered |= runs[best]

    # A case whose points the others all hit is dropped, the longest first
    base = set().union(*(runs[entry] for entry in kept)) if kept else set()
    for entry in sorted(chosen, key=lambda name: -seconds[name]):
        others = base.union(*(runs[name] for name in chosen if name != entry))
        if runs[entry] <= others:
            chosen.remove(entry)

    def count(points, kind):
        return sum(1 for point in points if point[0] == kind)

    kinds = ("line", "branch", "cover")
    print("points hit by every run together: " + ", ".join(f"{count(every, kind)} {kind}" for kind in kinds))
    print("points hit by the kept runs alone: " + ", ".join(f"{count(base, kind)} {kind}" for kind in kinds))
    print(f"kept runs: {len(kept)}, {sum(seconds[entry] for entry in kept):.0f} s")
    print(f"chosen runs: {len(chosen)} of {len(candidates)}, {sum(seconds[entry] for entry in chosen):.0f} s "
          f"of {sum(seconds[entry] for entry in candidates):.0f} s")
    print()

    # What each chosen case alone adds beyond the kept runs and the other chosen cases
    print(f"{'case':64} {'seconds':>7} {'line':>5} {'branch':>6} {'cover':>5}")
    for entry in sorted(chosen):
        others = base.union(*(runs[name] for name in chosen if name != entry))
        own = runs[entry] - others
        print(f"{entry:64} {seconds[entry]:7.0f} " + " ".join(f"{count(own, kind):>{max(5, len(kind))}}"
                                                              for kind in kinds))
    print()

    # The registrations of the tests that had cases to choose from. A test whose runs are all kept
    # stays as it is registered.
    tests = {}
    for entry in candidates:
        tests.setdefault(entry.partition(".")[0], [])
    for entry in sorted(runs):
        test, _, case = entry.partition(".")
        if test in tests and (entry in chosen or entry in kept):
            tests[test].append(case)
    for test, cases in sorted(tests.items()):
        print(f"{test}_VERILATOR := {1 if cases else 0}")
        if any(cases):
            print(f"{test}_VERILATOR_CASES := {' '.join(cases)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
