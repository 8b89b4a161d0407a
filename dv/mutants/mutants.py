"""Mutant table, unit files and test registrations shared by the draw and the runner."""

import re
from pathlib import Path

TABLE = Path("dv/mutants/table.tsv")
ENABLED = Path("dv/mutants/enabled.txt")
WAIVED = Path("dv/mutants/waived.txt")
LEFT = Path("dv/mutants/left.tsv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "kind", "operator"]

# Each block keeps its own share of rows, drawn across its own units
BLOCKS = {
    "bank": {
        "size": 30,
        "units": ["ingest", "ctx", "dec", "norm", "fir", "sel", "peak", "time", "clus", "topk", "out", "regs"],
    },
    "vrb": {
        "size": 10,
        "units": ["vrb_in", "vrb_wr", "vrb_trig", "vrb_rd", "vrb_dump", "vrb_regs"],
    },
    # The coincidence stage, and the lines of the ring writer and the register file that its
    # integration changed since the given commit. Those lines belong to this block alone.
    "coin": {
        "size": 8,
        "units": ["coin"],
        "changed": {"since": "121af7e", "units": ["out", "regs"]},
    },
    "fdmt": {
        "size": 10,
        "units": ["fdmt_in", "fdmt_tree", "fdmt_turn", "fdmt_sum", "fdmt_out", "fdmt_regs"],
    },
}
UNITS = [unit for block in BLOCKS.values() for unit in block["units"]]

# Designs whose rows share one table and one limit of two waived rows. The coincidence stage is
# part of the bank, so its rows count with the bank's.
DESIGNS = {"bank": "bank", "coin": "bank", "vrb": "ring-buffer controller", "fdmt": "FDMT front end"}
WAIVER_LIMIT = 2

# Units without a test folder of their own, and the test that exercises them
SHARED_TESTS = {"vrb_in": "unit_vrb_wr", "vrb_dump": "unit_vrb_dump"}
NOT_UNITS = re.compile(r"mfb_(top|vrb|fdmt|ram_\w+|rst_sync)\.v$")


def block_of(unit):
    return next(name for name, block in BLOCKS.items() if unit in block["units"])


def design_of(unit):
    return DESIGNS[block_of(unit)]


def waived_by_design(table):
    """Design -> ids of its rows that waived.txt lists."""
    waived = read_list(WAIVED)
    rows = {}
    for row in table:
        if row["id"] in waived:
            rows.setdefault(design_of(row["unit"]), []).append(row["id"])
    return rows


def read_table():
    if not TABLE.is_file():
        return []
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t") if lines else []
    if header != COLUMNS:
        raise SystemExit(f"{TABLE} does not start with the columns {' '.join(COLUMNS)}")
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]


def write_table(rows):
    text = "\t".join(COLUMNS) + "\n"
    for row in rows:
        text += "\t".join(row[column].replace("\t", " ") for column in COLUMNS) + "\n"
    TABLE.write_text(text)


def read_left():
    """Rows that have left the table, with the reason in a column of their own."""
    if not LEFT.is_file():
        return []
    return [dict(zip(COLUMNS + ["reason"], line.split("\t"))) for line in LEFT.read_text().splitlines()[1:]]


def write_left(rows):
    text = "\t".join(COLUMNS + ["reason"]) + "\n"
    for row in rows:
        text += "\t".join(row[column] for column in COLUMNS + ["reason"]) + "\n"
    LEFT.write_text(text)


def locate(lines, row):
    """Index of the mutated line, following it by its text if other edits moved it."""
    number = int(row["line"]) - 1

    def code(line):
        return line.split("//", 1)[0].strip()

    if 0 <= number < len(lines) and code(lines[number]) == row["old"]:
        return number

    # Of several lines with the same text, the nearest to the recorded one
    matches = [index for index, line in enumerate(lines) if code(line) == row["old"]]
    return min(matches, key=lambda index: abs(index - number), default=None)


def read_list(path):
    """First word of every line that is not blank or a comment, mapped to the rest."""
    entries = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split(None, 1)
            if words and not words[0].startswith("#"):
                entries[words[0]] = words[1].strip() if len(words) > 1 else ""
    return entries


def unit_files():
    """(path, unit) for every unit file, with submodules given to the unit that instantiates them."""
    files = sorted(path for path in Path("rtl").glob("mfb_*.v") if not NOT_UNITS.search(path.name))
    owner = {}
    for path in files:
        name = path.stem[len("mfb_"):]
        # the longest unit name that prefixes the file name owns it (vrb_regs, not regs)
        for unit in sorted(UNITS, key=len):
            if name == unit or name.startswith(unit + "_"):
                owner[path] = unit
    texts = {path: path.read_text() for path in files}
    for _ in range(3):
        for path in files:
            if path in owner:
                continue
            for parent, unit in list(owner.items()):
                if re.search(rf"^\s*{path.stem}\b", texts[parent], re.MULTILINE):
                    owner[path] = unit
                    break
    return [(str(path), owner[path]) for path in files if path in owner]


def registered_tests():
    """unit -> first test registered in dv/unit/<unit>, and the other tests under the key None."""
    tests = {}
    top = []
    for makefile in sorted(Path("dv").glob("**/test.mk")):
        text = makefile.read_text()
        unit = makefile.parent.name if makefile.parent.parent == Path("dv/unit") else None
        for name in re.findall(r"^TESTS\s*\+?=\s*(\S+)", text, re.MULTILINE):
            if unit:
                tests.setdefault(unit, name)
            else:
                top.append(name)
    for unit, name in SHARED_TESTS.items():
        tests.setdefault(unit, name)
    tests[None] = top
    return tests


def first_top_test(tests):
    return tests[None][0] if tests[None] else None
