#!/usr/bin/env python3
# Mutant equivalence proof with eqy

import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import ROOT, apply, copy_tree, read_table  # noqa: E402


def expand(tree, listing):
    entries = []
    for entry in (tree / listing).read_text().split("\n"):
        entry = entry.strip()
        if entry.startswith("-f "):
            entries += expand(tree, entry[3:].strip())
        elif entry:
            entries.append(str(tree / entry))
    return entries


# Elaborate the whole design and keep the module as bvx_top instantiates it, because a unit
# with interface ports cannot be elaborated as a top of its own
def read_step(tree, top, listing):
    listing.write_text("\n".join(expand(tree, "rtl/bvx_top.f")) + "\n")
    return (f"read_slang -f {listing} --top bvx_top --best-effort-hierarchy\n"
            f"hierarchy -top {instance_module(listing, top)}\n"
            f"rename -top {top}\n"
            f"prep -flatten -top {top}\n")


def instance_module(listing, top):
    modules = listing.with_suffix(".modules")
    subprocess.run(["yosys", "-q", "-p", f"read_slang -f {listing} --top bvx_top --best-effort-hierarchy; "
                    f"tee -q -o {modules} ls"], check=True)
    listed = modules.read_text().split()
    names = [name for name in listed if name == top or name.startswith(top + "$")]
    if not names:
        raise SystemExit(f"prove: no instance of {top} in bvx_top")
    return sorted(names)[0]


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
    print(f"prove: elaborating bvx_top to find {top}", flush=True)
    config = work / f"{row['id']}.eqy"
    config.write_text(
        "[gold]\n" + read_step(ROOT, top, work / "gold.f")
        + "\n[gate]\n" + read_step(gate, top, work / "gate.f")
        + f"\n[strategy simple]\nuse sat\ndepth {args.depth}\n"
        + f"\n[strategy sby]\nuse sby\ndepth {args.depth}\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", "-d", str(work / "eqy"), str(config)], cwd=ROOT)
    verdict = "equivalent" if result.returncode == 0 else "not proved equivalent"
    print(f"prove: {row['id']} {verdict}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
