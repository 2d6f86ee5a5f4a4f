#!/usr/bin/env python3
# Mutant equivalence proof with eqy

import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import ROOT, apply, copy_tree, read_table  # noqa: E402


def unit_sources(unit):
    entries = (ROOT / "dv" / "unit" / unit / "files.f").read_text().split()
    return [entry for entry in entries if entry.startswith("rtl/") and not entry.endswith("_checker.sv")]


def read_step(tree, sources, top, listing):
    common = (ROOT / "rtl" / "common_rtl.f").read_text().split()
    listing.write_text("".join(f"{tree / entry}\n" for entry in common + sources))
    return f"read_slang -f {listing} --top {top}\nprep -flatten -top {top}\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--build", default="build")
    parser.add_argument("--depth", type=int, default=8)
    args = parser.parse_args()

    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        print(f"prove: no row {args.id}")
        return 1
    row = rows[0]
    work = Path(args.build).resolve() / "mutants" / "prove" / row["id"]

    # Build the mutated tree and name the module that holds the line
    gate = work / "tree"
    copy_tree(gate)
    line = apply(row, gate)
    if line is None:
        print(f"prove: {row['id']} line is gone")
        return 1
    top = re.search(r"^\s*module\s+(\w+)", (ROOT / row["file"]).read_text(), re.MULTILINE).group(1)
    print(f"prove: {row['id']} {row['file']}:{line} in {top}")

    # Compare the product against the mutant, module by module
    sources = unit_sources(row["unit"])
    config = work / f"{row['id']}.eqy"
    config.write_text(
        "[gold]\n" + read_step(ROOT, sources, top, work / "gold.f")
        + "\n[gate]\n" + read_step(gate, sources, top, work / "gate.f")
        + f"\n[strategy simple]\nuse sat\ndepth {args.depth}\n"
        + f"\n[strategy sby]\nuse sby\ndepth {args.depth}\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "-d", str(work / "eqy"), str(config)], cwd=ROOT)
    verdict = "equivalent" if result.returncode == 0 else "not proved equivalent"
    print(f"prove: {row['id']} {verdict}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
