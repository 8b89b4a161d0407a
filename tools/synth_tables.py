#!/usr/bin/env python3
"""Per-unit and storage tables from the reports of tools/synth.tcl, as reStructuredText."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

MODULE = re.compile(r"^=== (.+) ===$")
CELL_TOTAL = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (\S+)")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
STAGE = re.compile(r"^\s+[\d.]+\s+[\d.]+ [v^]\s.*\s(\S+) -> \S+ \((\S+)\)")
ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): starts at \S+, arrives at \S+, is needed at \S+, slack (\S+)$")


def fail(message):
    sys.exit(f"synth_tables: {message}")


def read_cells(path):
    units = {}
    module = None
    for line in path.read_text().splitlines():
        match = MODULE.match(line)
        if match:
            module = match.group(1)
            if module == "design hierarchy":
                module = "total"
            units[module] = {"cells": None, "area": None, "flops": 0, "macros": defaultdict(int)}
            continue
        if module is None:
            continue
        match = CELL_TOTAL.match(line)
        if match:
            units[module]["cells"] = int(match.group(1))
            units[module]["area"] = float(match.group(2))
            continue
        match = CELL_LINE.match(line)
        if match:
            count, name = int(match.group(1)), match.group(3)
            if name.startswith("DFF"):
                units[module]["flops"] += count
            elif name.startswith("fake"):
                units[module]["macros"][name] += count
    for module, figures in units.items():
        if figures["cells"] is None:
            fail(f"no cell total for {module}")
    return units


def read_paths(path):
    paths = {}
    current = None
    for line in path.read_text().splitlines():
        match = ENDPOINT.match(line)
        if match:
            pin = match.group(1)
            unit = re.split(r"[./]", pin)[0] if "/" in pin else "top"
            current = {"end": pin, "slack": float(match.group(2)), "start": None, "levels": 0}
            paths[unit] = current
            continue
        if current is None:
            continue
        match = STARTPOINT.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        match = STAGE.match(line)
        if match and not match.group(2).startswith("DFF"):
            current["levels"] += 1
    for unit, figures in paths.items():
        if figures["start"] is None:
            fail(f"no startpoint for the path into {unit}")
    return paths


def read_estimate(path):
    """Latest register-to-register paths of the layout estimate, which lists a few of each kind."""
    paths = []
    for line in path.read_text().splitlines():
        if not line.startswith("Path from"):
            continue
        match = ESTIMATE_PATH.match(line)
        if not match:
            fail(f"unparsed estimate line: {line}")
        start, end, slack = match.groups()
        if "/" not in start or "/" not in end:
            continue
        paths.append({"unit": end.split("/")[0], "start": start, "end": end, "slack": float(slack)})
    if not paths:
        fail("no register-to-register path in the estimate")
    return paths


def read_registers(path):
    arrays = defaultdict(int)
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) < 2:
            fail(f"unparsed register line: {line}")
        if fields[1] != "kept":
            continue
        name = re.sub(r"\[\d+\]", "[]", fields[0])
        name = re.sub(r"\[\]$", "", name)
        arrays[name] += 1
    return arrays


def table(headers, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(headers, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(headers, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--instances", required=True, help="instance=module pairs, comma separated")
    parser.add_argument("--array-bits", type=int, default=4096)
    args = parser.parse_args()

    units = read_cells(args.folder / "cells.txt")
    paths = read_paths(args.folder / "unit_paths.txt")
    arrays = read_registers(args.folder / "registers.txt")
    estimate = read_estimate(args.folder / "estimate.txt")

    rows = []
    for pair in args.instances.split(","):
        instance, module = pair.split("=")
        matches = [name for name in units if name == module or name.startswith(module + "__")]
        if not matches:
            fail(f"no cell count for {module}")
        figures = units[matches[0]]
        macros = sum(figures["macros"].values())
        path = paths.get(instance)
        if path is None:
            fail(f"no path into {instance}")
        rows.append([module, f"{figures['cells']:,}", f"{figures['area']:,.0f}", f"{figures['flops']:,}",
                     macros, f"{path['slack']:.0f}", path["levels"]])
    total = units["total"]
    rows.append(["whole block", f"{total['cells']:,}", f"{total['area']:,.0f}",
                 f"{sum(u['flops'] for n, u in units.items() if n != 'total'):,}",
                 sum(sum(u["macros"].values()) for n, u in units.items() if n != "total"),
                 f"{min(p['slack'] for p in paths.values()):.0f}", ""])
    print(table(["unit", "cells", "area (um2)", "flops", "RAM macros", "worst slack (ps)", "cells on path"], rows))
    print()
    rows = []
    for instance in paths:
        path = paths[instance]
        rows.append([instance, path["start"], path["end"]])
    print(table(["unit", "startpoint", "endpoint"], rows))
    print()
    rows = [[path["unit"], path["start"], path["end"], f"{path['slack']:.0f}"] for path in estimate]
    print(table(["unit", "startpoint (estimate)", "endpoint (estimate)", "slack (ps)"], rows))
    print()
    big = sorted(((bits, name) for name, bits in arrays.items() if bits > args.array_bits), reverse=True)
    print(table(["flop array", "bits"], [[name, f"{bits:,}"] for bits, name in big]))


if __name__ == "__main__":
    main()
