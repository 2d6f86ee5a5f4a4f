#!/usr/bin/env python3
# Mutant runs

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.tsv"
SURVIVORS = Path(__file__).resolve().parent / "survivors.txt"
TREE_PARTS = ["Makefile", "rtl", "dv", "sw"]

# A line that every testbench prints only for a failed check or assertion
FAILURE = re.compile(r"\bFAIL\b|\bERROR\b|%Error")

# Seconds that one mutant of each unit took with ccache on the CI machine, so that the
# longest start first
UNIT_SECONDS = {"ero": 170, "ibm": 135, "ecs": 110, "vca": 56, "eoq": 45, "eps": 45, "dsp": 38,
                "hrx": 30, "lnk": 20, "hlt": 19, "reg": 14}


def read_table():
    rows = []
    columns = None
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if columns is None:
            columns = fields
        else:
            rows.append(dict(zip(columns, fields)))
    return rows


# Rows known to survive, each with its reason, as the README's known issues list them
def read_survivors():
    if not SURVIVORS.exists():
        return {}
    listed = {}
    for text in SURVIVORS.read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            identifier, _, reason = text.partition(" ")
            listed[identifier] = reason.strip()
    return listed


def make_command(test, build):
    if test.startswith("unit-"):
        return ["make", "--no-print-directory", test, f"BUILD={build}"]
    return ["make", "--no-print-directory", "-f", "dv/top.mk", "top-test", f"BUILD={build}",
            f"TOP_TESTS={test}", "JOBS=2"]


def test_binary(test, build):
    if test.startswith("unit-"):
        unit = test[len("unit-"):]
        return build / "unit" / unit / f"tb_{unit}"
    return build / "top" / "tb_top"


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for part in TREE_PARTS:
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, destination / part, ignore=shutil.ignore_patterns("mutants"))
        else:
            shutil.copy2(source, destination / part)
    # A listed known failure must not pass for a kill or hide one
    (destination / "dv" / "known_failures.txt").write_text("")


# Find the drawn line by its text, nearest to the recorded line number
def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    recorded = int(row["line"]) - 1
    index = min(matches, key=lambda match: abs(match - recorded))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


# Run the test and, when stop_early is set, end it at its first failure line, because the test
# can no longer pass once it has printed one
def run_test(test, tree, build, timeout, log, stop_early=False):
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)
    process = subprocess.Popen(make_command(test, build), cwd=tree, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace", start_new_session=True)
    expired = threading.Event()
    timer = threading.Timer(timeout, lambda: (expired.set(), stop(process)))
    timer.start()
    stopped_at = None
    for text in process.stdout:
        log.write(text)
        if stop_early and stopped_at is None and test_binary(test, build).exists() and FAILURE.search(text):
            stopped_at = text.strip()
            log.write("mutants: test stopped at its first failure\n")
            stop(process)
    process.wait()
    timer.cancel()
    if expired.is_set() and stopped_at is None:
        return "timed out"
    if not test_binary(test, build).exists():
        return "not built"
    if stopped_at is not None:
        return "failed"
    return "passed" if process.returncode == 0 else "failed"


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
    except ProcessLookupError:
        pass


def run_row(row, work, timeout):
    directory = work / row["id"]
    tree = directory / "tree"
    copy_tree(tree)
    line = apply(row, tree)
    if line is None:
        return row, "gone", 0, None
    start = time.time()
    with (directory / "run.log").open("w") as log:
        outcome = run_test(row["test"], tree, directory / "build", timeout, log, stop_early=True)
    verdict = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    return row, verdict, time.time() - start, line


def run_baseline(test, work, timeout):
    directory = work / "baseline" / test
    directory.mkdir(parents=True, exist_ok=True)
    with (directory / "run.log").open("w") as log:
        return test, run_test(test, ROOT, directory / "build", timeout, log)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    # Each testbench build compiles on two threads, so run one row per two cores
    parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per row")
    parser.add_argument("--units", default="", help="space-separated units, all by default")
    parser.add_argument("--ids", default="", help="space-separated row ids, all by default")
    parser.add_argument("--no-baseline", action="store_true",
                        help="trust that the unit tests have just passed on the unmutated tree")
    args = parser.parse_args()

    work = Path(args.build).resolve() / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split()]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split()]
    print(f"mutants: {len(rows)} rows from {TABLE.relative_to(ROOT)}, {args.jobs} at a time", flush=True)

    # Run each named test once on the unmutated tree
    skipped = set()
    if not args.no_baseline:
        tests = sorted({row["test"] for row in rows})
        with ThreadPoolExecutor(args.jobs) as pool:
            for test, outcome in pool.map(lambda test: run_baseline(test, work, args.timeout), tests):
                print(f"mutants: baseline {test} {outcome}", flush=True)
                if outcome != "passed":
                    skipped.add(test)
    else:
        known = ROOT / "dv" / "known_failures.txt"
        listed = {text.split()[0] for text in known.read_text().splitlines()
                  if text.strip() and not text.startswith("#")} if known.exists() else set()
        skipped = {row["test"] for row in rows if row["test"] in listed}
    for row in rows:
        if row["test"] in skipped:
            print(f"mutants: {row['id']} not run, {row['test']} fails without the mutant", flush=True)
    rows = [row for row in rows if row["test"] not in skipped]

    # Apply each row to its own copy and run its test, longest units first
    rows.sort(key=lambda row: -UNIT_SECONDS.get(row["unit"], 60))
    results = []
    with ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_row, row, work, args.timeout) for row in rows]
        for future in as_completed(futures):
            row, verdict, seconds, line = future.result()
            where = f"{row['file']}:{line}" if line else row["file"]
            print(f"mutants: {row['id']} {row['unit']} {verdict} ({row['test']}, {where}, {seconds:.0f} s)",
                  flush=True)
            results.append((row, verdict))

    # Summarize, counting a kill as a pass
    results.sort(key=lambda result: result[0]["id"])
    with (work / "results.tsv").open("w") as summary:
        for row, verdict in results:
            summary.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\n")
    for verdict in ("survived", "timed out", "not built", "gone"):
        ids = [row["id"] for row, seen in results if seen == verdict]
        if ids:
            print(f"mutants: {verdict}: {' '.join(ids)}")
    listed = read_survivors()
    for row, verdict in results:
        if row["id"] in listed and verdict == "killed":
            print(f"mutants: {row['id']} is listed as a survivor but was killed, take it off the list")
        if row["id"] in listed and verdict == "survived":
            print(f"mutants: {row['id']} survived as listed: {listed[row['id']]}")
    passed = sum(1 for _, verdict in results if verdict == "killed")
    failed = sum(1 for row, verdict in results
                 if verdict == "timed out" or (verdict == "survived" and row["id"] not in listed))
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and not skipped else 1


if __name__ == "__main__":
    sys.exit(main())
