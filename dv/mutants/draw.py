#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

import mutants

FIRST_SEED = "murray-mfb mutants"
CONTROL_WORDS = {
    "state", "fsm", "valid", "vld", "ready", "rdy", "count", "cnt", "busy", "done", "start",
    "full", "empty", "ptr", "head", "tail", "req", "ack", "grant", "en", "enable", "last",
    "first", "pending", "stall", "flush", "idle", "retire", "active", "credit", "wrap",
    "swap", "next", "beat", "issue", "hold", "seq", "slot", "level", "phase", "step",
}
SKIPPED_WORDS = {
    "module", "endmodule", "input", "output", "inout", "wire", "reg", "integer", "genvar",
    "localparam", "parameter", "generate", "endgenerate", "function", "endfunction", "for",
    "always", "initial", "begin", "end", "endcase", "default", "case", "casez",
}


def mask_brackets(code):
    """Blank out indexes, part-selects and replication counts, so that no width is mutated."""
    masked = list(code)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth:
            masked[index] = " "
        if char == "]" and depth:
            depth -= 1

    # A parenthesized count right after an opening brace is a replication
    for match in re.finditer(r"\{\s*\(", code):
        level = 0
        for index in range(match.end() - 1, len(code)):
            level += {"(": 1, ")": -1}.get(code[index], 0)
            masked[index] = " "
            if level == 0:
                break
    return "".join(masked)


def replace_at(code, start, end, text):
    return code[:start] + text + code[end:]


def swap_operator(pattern, new):
    def apply(code, masked):
        match = re.search(pattern, masked)
        if not match:
            return None
        return replace_at(code, match.start(), match.end(), new)
    return apply


def const_plus_one(code, masked):
    match = re.search(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b", masked)
    if match:
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
        value = (int(match.group(3).replace("_", ""), base) + 1) % (1 << width)
        digits = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[match.group(2)]
        return replace_at(code, match.start(), match.end(), f"{width}'{match.group(2)}{digits}")
    equals = re.search(r"(<=|=)", masked)
    if equals is None:
        return None
    for number in re.finditer(r"(?<![\w'.])(\d+)(?![\w'.])", masked[equals.end():]):
        start = equals.end() + number.start()
        return replace_at(code, start, start + len(number.group(1)), str(int(number.group(1)) + 1))
    return None


def invert_condition(code, masked):
    match = re.search(r"\bif\s*\(", code)
    if match is None or "rst_n" in code:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[match.end():index]
                return replace_at(code, match.end(), index, f"!({condition})")
    return None


def drop_reset_value(code, masked, in_reset):
    match = re.fullmatch(r"(\s*)(\w+)(\s*<=\s*)(.+);", code)
    if not in_reset or match is None or match.group(4).strip() == match.group(2):
        return None
    return f"{match.group(1)}{match.group(2)}{match.group(3)}{match.group(2)};"


# Fixed operator list, in the order used to choose among those that apply
OPERATORS = [
    ("eq_to_ne", swap_operator(r"==", "!=")),
    ("ne_to_eq", swap_operator(r"!=", "==")),
    ("lt_to_le", swap_operator(r"(?<![<])<(?![<=])", "<=")),
    ("gt_to_ge", swap_operator(r"(?<![>\-=])>(?![>=])", ">=")),
    ("ge_to_gt", swap_operator(r"(?<![>])>=", ">")),
    ("add_to_sub", swap_operator(r"(?<![+])\+(?![+:=])", "-")),
    ("sub_to_add", swap_operator(r"(?<![-])-(?![-:>])", "+")),
    ("and_to_or", swap_operator(r"(?<!&)&(?!&)", "|")),
    ("or_to_and", swap_operator(r"(?<!\|)\|(?![|\-=])", "&")),
    ("land_to_lor", swap_operator(r"&&", "||")),
    ("lor_to_land", swap_operator(r"\|\|", "&&")),
    ("const_plus_one", const_plus_one),
    ("invert_condition", invert_condition),
    ("drop_reset_value", None),
]


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def line_kind(code):
    words = set()
    for name in re.findall(r"[A-Za-z_]\w*", code):
        words.update(part.lower() for part in name.split("_"))
    if re.search(r"\b(if|case)\b", code) or words & CONTROL_WORDS:
        return "control"
    return "datapath"


def candidates(path, unit):
    """Lines of one file that at least one operator can mutate."""
    lines = Path(path).read_text().splitlines()
    found = []
    reset_depth = None
    in_block_comment = False
    for number, line in enumerate(lines, start=1):
        text = line
        if in_block_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in text:
            in_block_comment = "*/" not in text.split("/*", 1)[1]
            text = text.split("/*", 1)[0]
        code = strip_comment(text)
        stripped = code.strip()

        # Track the reset branch of a clocked block
        if re.fullmatch(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin", stripped):
            reset_depth = 1
            continue
        in_reset = reset_depth is not None
        if in_reset:
            for word in re.findall(r"\b(begin|end)\b", stripped):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break
            if reset_depth == 0:
                reset_depth = None
                continue

        if not stripped or stripped[0] in "`.()":
            continue
        first_word = re.match(r"\w*", stripped).group(0)
        conditional = re.match(r"(end\s+)?(else\s+)?if\b", stripped)
        if first_word in SKIPPED_WORDS and not conditional:
            continue
        masked = mask_brackets(code)
        options = []
        for name, apply in OPERATORS:
            if name == "drop_reset_value":
                new = drop_reset_value(code, masked, in_reset)
            elif in_reset:
                new = None
            else:
                new = apply(code, masked)
            if new is not None and new != code:
                options.append((name, new))
        if options:
            found.append({
                "unit": unit, "file": str(path), "line": number, "old": code.strip(),
                "options": options, "kind": "control" if in_reset else line_kind(code),
            })
    return found


def changed_lines(path, since):
    """Line numbers of a file that differ from the given commit, as git diff counts them."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", str(path)],
                            capture_output=True, text=True, check=True)
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(hunk.group(1))
        numbers.update(range(start, start + int(hunk.group(2) or "1")))
    return numbers


def changed_pools():
    """Block -> {(file, line number)} of the changed lines that a block takes from other units."""
    pools = {}
    for name, block in mutants.BLOCKS.items():
        changed = block.get("changed")
        if changed:
            pools[name] = {
                (path, number)
                for path, unit in mutants.unit_files() if unit in changed["units"]
                for number in changed_lines(path, changed["since"])
            }
    return pools


def block_of_line(unit, path, number, pools):
    for name, lines in pools.items():
        if (path, number) in lines:
            return name
    return mutants.block_of(unit)


def random_source(path, seed, size=1 << 20):
    # shuf needs a byte stream, and this one is the same on every machine
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(seed + counter.to_bytes(8, "little")).digest()
        counter += 1
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_bytes(bytes(stream))


def shuffled(keys, source):
    result = subprocess.run(
        ["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
        capture_output=True, text=True, check=True,
    )
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default=FIRST_SEED, help="text that seeds shuf's random source")
    parser.add_argument("--no-build", nargs="*", default=[], metavar="ID",
                        help="rows that a mutant run reported as not building")
    parser.add_argument("--top-test", default=None, help="test for units without a test of their own")
    parser.add_argument("--block", default="bank", choices=sorted(mutants.BLOCKS),
                        help="block whose share of the table is drawn")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    # Rows leave only when their line is gone or they do not build, and are listed with the reason
    table = mutants.read_table()
    ids = {row["id"] for row in table}
    unknown = set(args.no_build) - ids
    if unknown:
        sys.exit(f"no rows {' '.join(sorted(unknown))} in {mutants.TABLE}")
    kept = []
    left = mutants.read_left()
    for row in table:
        lines = Path(row["file"]).read_text().splitlines() if Path(row["file"]).is_file() else []
        if mutants.locate(lines, row) is None:
            left.append(dict(row, reason="line gone"))
        elif row["id"] in args.no_build:
            left.append(dict(row, reason="does not build"))
        else:
            kept.append(row)
    for row in left[len(mutants.read_left()):]:
        print(f"{row['id']}  leaves the table: {row['reason']}")

    # Draw as many rows of each kind as the block's share lacks, so it keeps its size and balance
    pools = changed_pools()
    size = mutants.BLOCKS[args.block]["size"]
    wanted = {"control": (size + 1) // 2, "datapath": size // 2}
    for row in kept:
        lines = Path(row["file"]).read_text().splitlines()
        number = mutants.locate(lines, row) + 1
        if block_of_line(row["unit"], row["file"], number, pools) == args.block:
            wanted[row["kind"]] -= 1

    tests = mutants.registered_tests()
    top_test = args.top_test or mutants.first_top_test(tests)
    pool = []
    for path, unit in mutants.unit_files():
        pool.extend(entry for entry in candidates(path, unit)
                    if block_of_line(unit, path, entry["line"], pools) == args.block)
    taken = {(row["file"], row["old"]) for row in table + left}
    pool = [entry for entry in pool if (entry["file"], entry["old"]) not in taken]

    source = Path(args.work) / "random-source"
    random_source(source, args.seed.encode())
    rows = []
    next_id = 1 + max((int(row["id"][1:]) for row in table + left), default=0)
    for kind in ("control", "datapath"):
        entries = {f"{entry['file']}:{entry['line']}": entry for entry in pool if entry["kind"] == kind}
        for key in shuffled(sorted(entries), source)[:max(wanted[kind], 0)]:
            entry = entries[key]
            name, new = entry["options"][entry["line"] % len(entry["options"])]
            test = tests.get(entry["unit"], top_test)
            if test is None:
                sys.exit(f"no test can catch faults in {entry['unit']}: pass --top-test")
            rows.append({
                "id": f"m{next_id:02d}", "unit": entry["unit"], "file": entry["file"],
                "line": str(entry["line"]), "old": entry["old"], "new": new.strip(),
                "test": test, "kind": kind, "operator": name,
            })
            next_id += 1

    mutants.write_table(kept + rows)
    if len(left) > len(mutants.read_left()):
        mutants.write_left(left)
    for row in rows:
        print(f"{row['id']}  {row['unit']:7} {row['kind']:8} {row['file']}:{row['line']}  {row['operator']}")
    print(f"{len(rows)} rows drawn with seed '{args.seed}', {len(kept) + len(rows)} in the table")


if __name__ == "__main__":
    main()
