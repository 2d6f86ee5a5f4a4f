#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import random
import re
import subprocess
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.tsv"
HEADER = [
    "# Deliberate test bugs. Each row is a one-line RTL fault that make mutants applies to a copy",
    "# of the tree, never to the product, and runs against the named test, which must fail.",
    "# A row leaves this table only if it does not build or its line is gone; later draws only add rows.",
    "# The anchor is the nearest line above the drawn one that is unique in its file, and picks the",
    "# drawn line where its old text stands on several lines.",
]
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "anchor"]

# Words that mark a line as control logic rather than datapath
CONTROL_WORDS = re.compile(
    r"state|valid|ready|grant|request|credit|xoff|xon|stall|full|empty|busy|pending|"
    r"enable|arbit|pointer|head|tail|count|pop|push|accept|token|start|done|last|first|"
    r"hold|lock|idle|wait|retry|drop|discard|flush|block|allow|select",
    re.IGNORECASE,
)

SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|import\b|package\b|typedef\b|localparam\b|parameter\b|"
    r"input\b|output\b|inout\b|logic\b|wire\b|bit\b|int\b|genvar\b|function\b|endfunction|"
    r"case\b|unique\b|end\b|begin\b|default:\s*$|assert\b|cover\b|assume\b|\$|\)|\.)"
)

ENUM_ITEM = re.compile(r"^\s*[A-Z][A-Z0-9_]*\s*=\s*[^=]")


def balanced_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


# Fault operators, each returning the mutated line or None
def invert_condition(line):
    match = re.search(r"\b(if|while)\s*\(", line)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = balanced_end(line, open_index)
    if close_index < 0:
        return None
    inner = line[open_index + 1:close_index]
    return line[:open_index + 1] + "!(" + inner + ")" + line[close_index:]


def swap_logic(line):
    if "&&" in line:
        return line.replace("&&", "||", 1)
    if "||" in line:
        return line.replace("||", "&&", 1)
    return None


def replace_comparison(line):
    code = line.split("//")[0]
    for old, new in ((" == ", " != "), (" != ", " == "), (" >= ", " > "), (" > ", " >= "),
                     (" < ", " <= ")):
        if old in code:
            return line.replace(old, new, 1)
    return None


def step_constant(line):
    code = line.split("//")[0]
    # Leave bit selects and part selects alone
    for match in re.finditer(r"(?<![\w'\[:$])(\d+)'d(\d+)\b|(?<![\w'\[:$.])(\d+)\b(?![\w'\]:])", code):
        if match.group(2) is not None:
            value = int(match.group(2))
            width = match.group(1)
            stepped = value + 1 if value == 0 else value - 1
            new_text = f"{width}'d{stepped}"
        else:
            value = int(match.group(3))
            stepped = value + 1 if value <= 1 else value - 1
            new_text = str(stepped)
        return line[:match.start()] + new_text + line[match.end():]
    return None


def stick_bit(line):
    if "1'b1" in line:
        return line.replace("1'b1", "1'b0", 1)
    if "1'b0" in line:
        return line.replace("1'b0", "1'b1", 1)
    return None


def drop_negation(line):
    code = line.split("//")[0]
    match = re.search(r"!(?!=)\s*(?=[\w(])", code)
    if not match:
        return None
    return line[:match.start()] + line[match.end():]


def swap_add(line):
    code = line.split("//")[0]
    if " + " in code:
        return line.replace(" + ", " - ", 1)
    if " - " in code:
        return line.replace(" - ", " + ", 1)
    return None


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_logic": swap_logic,
    "replace_comparison": replace_comparison,
    "step_constant": step_constant,
    "stick_bit": stick_bit,
    "drop_negation": drop_negation,
    "swap_add": swap_add,
}


# Take the nearest line above that stands once in the file and holds a word, not a bare
# keyword or bracket
def anchor_for(texts, index, counts):
    for text in reversed(texts[:index]):
        text = text.strip()
        if counts[text] == 1 and re.search(r"[A-Za-z_]{4,}", text):
            return text
    return ""


def unit_files():
    owner = {}
    for files in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        unit = files.parent.name
        for entry in files.read_text().split():
            if entry.startswith("rtl/") and not entry.endswith(("_pkg.sv", "_checker.sv")):
                owner.setdefault(entry, unit)
    return owner


# Name a file by the design unit whose prefix it carries, or by its testbench where that
# prefix is no unit of its own (bvx_eps files are tested by unit-eoq, bvx_crc32_beat by unit-lnk)
def design_unit(path, testbench):
    prefix = Path(path).stem.split("_")[1]
    if list((ROOT / "rtl").glob(f"*/bvx_{prefix}.sv")):
        return prefix
    return testbench


def candidates(owner, taken):
    lines = []
    for path, unit in sorted(owner.items()):
        texts = (ROOT / path).read_text().splitlines()
        counts = Counter(text.strip() for text in texts)
        for number, text in enumerate(texts, start=1):
            if SKIP_LINE.match(text) or not text.strip() or (path, text.strip()) in taken:
                continue
            # Reset branches and enum encodings give faults that every test or the compiler finds
            if "rst_n" in text or ENUM_ITEM.match(text):
                continue
            if any(operator(text) not in (None, text) for operator in OPERATORS.values()):
                kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
                lines.append((design_unit(path, unit), unit, kind, path, number, text,
                              anchor_for(texts, number - 1, counts)))
    return lines


def shuf(items, count):
    if not items or count <= 0:
        return []
    numbered = "\n".join(str(index) for index in range(len(items))) + "\n"
    picked = subprocess.run(["shuf", "-n", str(count)], input=numbered, capture_output=True,
                            text=True, check=True).stdout.split()
    return [items[int(index)] for index in picked]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default="", help="space-separated units to draw from, all by default")
    parser.add_argument("--per-unit", type=int, default=0,
                        help="rows from each design unit named in --units, instead of --count in all")
    args = parser.parse_args()

    # Read rows drawn before
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if text and not text.startswith("#") and not text.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, text.split("\t"))))
    taken = {(row["file"], row["old"].strip()) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    # Draw half the lines from control logic
    print(f"draw: scanning unit RTL, {len(rows)} rows already in the table")
    owner = unit_files()
    pool = candidates(owner, taken)
    units = args.units.split()
    if units:
        pool = [line for line in pool if line[0] in units or (not args.per_unit and line[1] in units)]
    groups = [(unit, [line for line in pool if line[0] == unit]) for unit in units] if args.per_unit \
        else [("all", pool)]
    drawn = []
    for name, lines in groups:
        control = [line for line in lines if line[2] == "control"]
        data = [line for line in lines if line[2] == "data"]
        print(f"draw: {name}: {len(control)} control and {len(data)} datapath candidate lines")
        count = args.per_unit or args.count
        half = min(count // 2, len(control))
        drawn += shuf(control, half) + shuf(data, count - half)

    # Pick each line's fault from the operators that change it
    for unit, testbench, kind, path, number, text, anchor in drawn:
        names = [name for name, operator in OPERATORS.items() if operator(text) not in (None, text)]
        seed = int(hashlib.sha256(f"{path}:{text}".encode()).hexdigest(), 16)
        name = random.Random(seed).choice(names)
        rows.append({
            "id": f"m{next_id:02d}",
            "unit": unit,
            "kind": kind,
            "file": path,
            "line": str(number),
            "operator": name,
            "old": text.strip(),
            "new": OPERATORS[name](text).strip(),
            "test": f"unit-{testbench}",
            "anchor": anchor,
        })
        print(f"draw: m{next_id:02d} {unit} {path}:{number} {name}")
        next_id += 1

    # Write the table back with the new rows appended
    with TABLE.open("w") as table:
        table.write("\n".join(HEADER) + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row.get(column, "") for column in COLUMNS) + "\n")
    print(f"draw: {len(drawn)} rows added, {len(rows)} in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
