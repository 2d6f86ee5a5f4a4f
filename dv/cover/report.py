#!/usr/bin/env python3
"""Coverage summary per RTL unit and per functional bin."""

import argparse
import collections
import os
import re
import sys

UNITS = ["hrx", "ibm", "vca", "dsp", "lnk", "hlt", "ero", "eoq", "ecs", "eps", "reg", "mcp", "rst", "common"]

# The top holds only instances and continuous assignments, which line coverage does not instrument
OPTIONAL_UNITS = ["top"]

# File name stems that belong to a unit other than their own prefix
UNIT_OF_STEM = {"crc32": "lnk", "hec": "lnk", "msg": "hlt", "mc": "hlt"}

TARGET = 90.0
LARGE_CROSS = 64


class ParseError(Exception):
    pass


def read_points(path):
    """Return the coverage points of a Verilator data file as (fields, count)."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1:
                if not line.startswith("# SystemC::Coverage"):
                    raise ParseError(f"{path}:{number}: not a coverage data file")
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ParseError(f"{path}:{number}: cannot parse: {line[:120]!r}")
            fields = {}
            for pair in match.group(1).split("\x01")[1:]:
                key, separator, value = pair.partition("\x02")
                if not separator:
                    raise ParseError(f"{path}:{number}: field without value: {pair[:60]!r}")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def unit_of(path):
    """Unit of an RTL file, None for files outside the measured design."""
    path = os.path.normpath(path)
    if not path.startswith("rtl" + os.sep):
        return None
    name = os.path.basename(path)
    if name.endswith("_checker.sv"):
        return None
    if path.startswith(os.path.join("rtl", "common")):
        return "common"
    if path.startswith(os.path.join("rtl", "top")):
        return "top"
    stem = re.match(r"bvx_([a-z0-9]+)", name)
    if not stem:
        raise ParseError(f"{path}: RTL file without the bvx_ prefix")
    stem = stem.group(1)
    unit = UNIT_OF_STEM.get(stem, stem)
    if unit not in UNITS + OPTIONAL_UNITS:
        raise ParseError(f"{path}: no unit for this file")
    return unit


def expand_lines(span):
    lines = set()
    for part in span.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ParseError(f"line span {span!r} not understood")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def merge_code_points(points):
    """Sum line and branch points over instances, keyed by their place in the source."""
    merged = {}
    for fields, count in points:
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        unit = unit_of(fields["f"])
        if unit is None:
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""), kind)
        if key not in merged:
            merged[key] = {"unit": unit, "count": 0, "lines": expand_lines(fields.get("S", ""))}
        merged[key]["count"] += count
    return merged


def code_summary(merged):
    """Per unit: covered and total lines, branches, and the uncovered lines of each file."""
    line_state = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    for (path, _line, _column, _comment, kind), point in merged.items():
        unit = point["unit"]
        if kind == "branch":
            branches[unit][1] += 1
            branches[unit][0] += point["count"] > 0

        # A line counts as covered when a block or branch arm that holds it ran
        for line in point["lines"]:
            covered = point["count"] > 0
            line_state[path][line] = line_state[path].get(line, False) or covered
    lines = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(dict)
    for path, states in line_state.items():
        unit = unit_of(path)
        lines[unit][1] += len(states)
        lines[unit][0] += sum(states.values())
        gaps = sorted(line for line, covered in states.items() if not covered)
        if gaps:
            missed[unit][path] = gaps
    return lines, branches, missed


def ranges(numbers):
    runs = []
    for number in numbers:
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return runs


def write_uncovered(missed, folder):
    """Write the uncovered lines of every unit with their source text."""
    os.makedirs(folder, exist_ok=True)
    for unit, files in missed.items():
        with open(os.path.join(folder, unit + ".txt"), "w", encoding="utf-8") as report:
            for path in sorted(files):
                try:
                    with open(path, encoding="utf-8") as source:
                        text = source.read().split("\n")
                except OSError:
                    text = []
                report.write(f"== {path}: {len(files[path])} lines not covered\n")
                for first, last in ranges(files[path]):
                    report.write(f"-- lines {first}-{last}\n")
                    for line in range(first, last + 1):
                        if line - 1 < len(text):
                            report.write(f"{line:6d}  {text[line - 1]}\n")


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 0.0


def functional_summary(points):
    """Bins of every covergroup, summed over tests."""
    groups = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        name = fields["h"]
        group, _, rest = name.partition(".")
        point, _, bin_name = rest.partition(".")
        bins = groups.setdefault(group, collections.OrderedDict()).setdefault(point, collections.OrderedDict())
        bins[bin_name] = bins.get(bin_name, 0) + count
    return groups


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--out", required=True, help="folder for the uncovered lines and bin lists")
    arguments = parser.parse_args()

    try:
        points = read_points(arguments.data)
        merged = merge_code_points(points)
        lines, branches, missed = code_summary(merged)
    except (ParseError, KeyError, ValueError, UnicodeDecodeError) as error:
        print(f"coverage: {error}")
        return 1

    # Line and branch coverage per unit
    status = 0
    print(f"{'unit':8s} {'lines':>15s} {'line %':>7s} {'branches':>15s} {'branch %':>8s}")
    below = []
    for unit in UNITS + [unit for unit in OPTIONAL_UNITS if lines[unit][1]]:
        if lines[unit][1] == 0:
            print(f"{unit:8s} no line coverage points")
            status = 1
            continue
        line_share = percent(lines[unit])
        flag = "" if line_share >= TARGET else f"  below {TARGET:.0f}%"
        if flag:
            below.append(unit)
        print(f"{unit:8s} {lines[unit][0]:>7d}/{lines[unit][1]:<7d} {line_share:6.1f}% "
              f"{branches[unit][0]:>7d}/{branches[unit][1]:<7d} {percent(branches[unit]):7.1f}%{flag}")
    total_lines = [sum(lines[unit][0] for unit in UNITS), sum(lines[unit][1] for unit in UNITS)]
    total_branches = [sum(branches[unit][0] for unit in UNITS), sum(branches[unit][1] for unit in UNITS)]
    print(f"{'all':8s} {total_lines[0]:>7d}/{total_lines[1]:<7d} {percent(total_lines):6.1f}% "
          f"{total_branches[0]:>7d}/{total_branches[1]:<7d} {percent(total_branches):7.1f}%")
    print(f"units below {TARGET:.0f}% of lines: {' '.join(below) if below else 'none'}")
    write_uncovered(missed, os.path.join(arguments.out, "uncovered"))
    print(f"uncovered lines with their source: {os.path.join(arguments.out, 'uncovered')}")

    # Functional bins
    groups = functional_summary(points)
    if not groups:
        print("coverage: no functional coverage bins in the data")
        return 1
    hit_all = 0
    total_all = 0
    with open(os.path.join(arguments.out, "bins.txt"), "w", encoding="utf-8") as listing:
        for group, coverpoints in groups.items():
            for point, bins in coverpoints.items():
                hit = [name for name, count in bins.items() if count > 0]
                miss = [name for name, count in bins.items() if count == 0]
                hit_all += len(hit)
                total_all += len(bins)
                print(f"{group}.{point}: {len(hit)} of {len(bins)} bins hit")
                for name, count in bins.items():
                    listing.write(f"{group}.{point}.{name} {count}\n")
                if len(bins) > LARGE_CROSS:
                    print(f"  {len(miss)} bins missed, listed in {os.path.join(arguments.out, 'bins.txt')}")
                    continue
                if hit:
                    print("  hit:    " + " ".join(f"{name}({bins[name]})" for name in hit))
                if miss:
                    print("  missed: " + " ".join(miss))
    print(f"functional bins: {hit_all} of {total_all} hit")
    return status


if __name__ == "__main__":
    sys.exit(main())
