#!/usr/bin/env python3
# Mutant runs

import argparse
import itertools
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import traceback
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


class AmbiguousLine(Exception):
    pass


# Find the drawn line by its text. Where that text stands on several lines, take the first of
# them below the row's anchor, which is the nearest line above the drawn one that was unique in
# its file when the row was drawn. Without its anchor such a row is refused rather than
# applied to a line that may not be the drawn one.
def locate(row, lines):
    texts = [text.strip() for text in lines]
    matches = [index for index, text in enumerate(texts) if text == row["old"]]
    if len(matches) <= 1:
        return matches[0] if matches else None
    anchor = row.get("anchor", "")
    anchors = [index for index, text in enumerate(texts) if anchor and text == anchor]
    if len(anchors) != 1:
        raise AmbiguousLine(f"{row['id']}: old text on {len(matches)} lines of {row['file']} "
                            f"and its anchor found {len(anchors)} times")
    below = [index for index in matches if index > anchors[0]]
    if not below:
        raise AmbiguousLine(f"{row['id']}: old text on {len(matches)} lines of {row['file']}, "
                            f"none below its anchor")
    return below[0]


def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return None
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
    try:
        line = apply(row, tree)
    except AmbiguousLine as problem:
        print(f"mutants: {problem}", flush=True)
        return row, "ambiguous", 0, None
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


def listed_failures():
    known = ROOT / "dv" / "known_failures.txt"
    if not known.exists():
        return set()
    return {text.split()[0] for text in known.read_text().splitlines() if text.strip() and not text.startswith("#")}


# Run queued baselines and rows on a fixed number of workers, baselines first and then the
# rows of the longest units
class Pool:
    def __init__(self, jobs, work, timeout):
        self.tasks = queue.PriorityQueue()
        self.results = queue.Queue()
        self.order = itertools.count()
        self.queued = 0
        self.work = work
        self.timeout = timeout
        self.workers = [threading.Thread(target=self.serve, daemon=True) for _ in range(jobs)]
        for worker in self.workers:
            worker.start()

    # Report a task that raised as an error, so that the run never waits on a lost result
    def serve(self):
        while True:
            *_, kind, item = self.tasks.get()
            try:
                if kind == "baseline":
                    result = run_baseline(item, self.work, self.timeout)
                else:
                    result = run_row(item, self.work, self.timeout)
            except Exception:
                traceback.print_exc()
                result = (item, "error") if kind == "baseline" else (item, "error", 0, None)
            self.results.put((kind, result))

    def add_baseline(self, test):
        unit = test[len("unit-"):]
        self.tasks.put((0, -UNIT_SECONDS.get(unit, 60), next(self.order), "baseline", test))
        self.queued += 1

    def add_row(self, row):
        self.tasks.put((1, -UNIT_SECONDS.get(row["unit"], 60), next(self.order), "row", row))
        self.queued += 1

    def next_result(self, wait):
        try:
            result = self.results.get(timeout=wait)
        except queue.Empty:
            return None
        self.queued -= 1
        return result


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
    parser.add_argument("--follow", metavar="FILE",
                        help="start the rows of a unit test once make has marked it passed in --build, "
                             "and give up on the others once FILE exists")
    parser.add_argument("--locate", action="store_true", help="print the line of each row and stop")
    args = parser.parse_args()

    rows = read_table()
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split()]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split()]

    # Show where each row applies in the present tree
    if args.locate:
        problems = 0
        for row in rows:
            try:
                index = locate(row, (ROOT / row["file"]).read_text().splitlines())
                print(f"mutants: {row['id']} {row['file']}:{index + 1 if index is not None else 'gone'}")
            except AmbiguousLine as problem:
                print(f"mutants: {problem}")
                problems += 1
        return 1 if problems else 0

    build = Path(args.build).resolve()
    work = build / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    print(f"mutants: {len(rows)} rows from {TABLE.relative_to(ROOT)}, {args.jobs} at a time", flush=True)
    waiting = {}
    for row in rows:
        waiting.setdefault(row["test"], []).append(row)
    pool = Pool(args.jobs, work, args.timeout)
    results = []
    began = time.time()

    def release(test):
        print(f"mutants: {test} passed, {len(waiting[test])} rows queued at {time.time() - began:.0f} s", flush=True)
        for row in waiting.pop(test):
            pool.add_row(row)

    def skip(test, reason):
        for row in waiting.pop(test):
            print(f"mutants: {row['id']} not run, {test} {reason}", flush=True)
            results.append((row, "not run"))

    # Gate each test's rows on the test passing without the mutant: on a run of its own here,
    # on the mark that make leaves for a passed unit test, or on the word of the caller
    if args.follow or args.no_baseline:
        for test in sorted(set(waiting) & listed_failures()):
            skip(test, "is listed in dv/known_failures.txt")
    if args.no_baseline:
        for test in sorted(waiting):
            release(test)
    elif not args.follow:
        for test in waiting:
            pool.add_baseline(test)

    # Collect the results as they come
    while waiting or pool.queued:
        if args.follow:
            ended = Path(args.follow).exists()
            for test in sorted(waiting):
                if (build / f"{test}.passed").exists():
                    release(test)
                elif ended:
                    skip(test, "did not pass")
        if not pool.queued:
            if waiting:
                time.sleep(5)
            continue
        result = pool.next_result(5 if args.follow and waiting else None)
        if result is None:
            continue
        kind, outcome = result
        if kind == "baseline":
            test, verdict = outcome
            print(f"mutants: baseline {test} {verdict}", flush=True)
            if verdict == "passed":
                release(test)
            else:
                skip(test, "fails without the mutant")
            continue
        row, verdict, seconds, line = outcome
        where = f"{row['file']}:{line}" if line else row["file"]
        print(f"mutants: {row['id']} {row['unit']} {verdict} ({row['test']}, {where}, {seconds:.0f} s)", flush=True)
        results.append((row, verdict))

    # Summarize, counting a kill as a pass
    results.sort(key=lambda result: int(result[0]["id"][1:]))
    with (work / "results.tsv").open("w") as summary:
        for row, verdict in results:
            summary.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\n")
    for verdict in ("survived", "timed out", "not built", "gone", "ambiguous", "error", "not run"):
        ids = [row["id"] for row, seen in results if seen == verdict]
        if ids:
            print(f"mutants: {verdict}: {' '.join(ids)}")
    listed = read_survivors()
    for row, verdict in results:
        if row["id"] in listed and verdict == "killed":
            print(f"mutants: {row['id']} is listed as a survivor but was killed, take it off the list")
        if row["id"] in listed and verdict == "survived":
            print(f"mutants: {row['id']} survived as listed: {listed[row['id']]}")
    print(f"mutants: rows ended at {time.time() - began:.0f} s")
    passed = sum(1 for _, verdict in results if verdict == "killed")
    failed = sum(1 for row, verdict in results
                 if verdict in ("timed out", "ambiguous", "error", "not run") or (verdict == "survived" and row["id"] not in listed))
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
