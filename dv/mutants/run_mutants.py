"""Apply each mutant of the enabled units to a copy of the tree and run its test.

A mutant is killed when its test fails. A mutant that does not build is
reported as such and is no kill. Survivors fail the run unless waived in
waivers.tsv (at most two, each with a reason).
"""

import argparse
import csv
import fnmatch
import json
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).parent
WORK = ROOT / "build" / "mutants"
BUILD_FAILED = ".build_failed"
DURATIONS = ROOT / "dv" / "tests" / "durations.json"
MAX_WAIVERS = 2
TIMEOUT_SECONDS = 1800


def read_tsv(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return [r for r in csv.DictReader(handle, delimiter="\t")]


def enabled_units():
    path = HERE / "enabled.txt"
    units = set()
    for line in path.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            units.add(line)
    return units


def expected_seconds(row, table):
    """Time of a row's tests when none fails, from the test durations; the builds come mostly from ccache."""
    seconds = 0.0
    for name in row["test"].split():
        for test, entry in table.get("tests", {}).items():
            if test == name or test.startswith(name + "["):
                seconds += entry["seconds"]
    return seconds


def row_environment():
    # the copies share the tree's compiler cache and wait for a build of the tree that is under way
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    env["BGL_ORIGIN_BUILD"] = str(ROOT / "build")
    env.pop("BGL_TIMES", None)
    return env


def run_one(row):
    start = time.monotonic()
    work = WORK / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    # the top-level bench reads its register map from the interface specification
    for folder in ("rtl", "dv", "doc"):
        shutil.copytree(ROOT / folder, work / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "mutants"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # the drawn line may have moved since the draw; take the nearest exact match
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return row, "line gone", "", ""
    index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    # a build that fails leaves a marker in its folder (bgl_sim.BUILD_FAILED), so it is never taken for a kill
    log = work / "pytest.log"
    with open(log, "w") as out:
        test = subprocess.Popen(
            [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider"] + row["test"].split(),
            cwd=work, env=row_environment(), stdout=out, stderr=subprocess.STDOUT)
        expired = threading.Event()

        def stop():
            expired.set()
            test.kill()

        timer = threading.Timer(TIMEOUT_SECONDS, stop)
        timer.start()
        # wait4 rather than wait, for the CPU time of the row's whole process tree
        _, code, usage = os.wait4(test.pid, 0)
        test.returncode = os.waitstatus_to_exitcode(code)
        timer.cancel()
    text = log.read_text()
    cost = f"{time.monotonic() - start:.0f} s, {usage.ru_utime + usage.ru_stime:.0f} CPU-s"
    if expired.is_set():
        status = f"timed out after {TIMEOUT_SECONDS} s"
    elif any((work / "build").rglob(BUILD_FAILED)):
        status = "does not build"
    else:
        status = "killed" if test.returncode != 0 else "survived"
    return row, status, cost, text[-2000:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ci", action="store_true", help="run the rows of the enabled units")
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--only", help="comma-separated unit globs to run instead of enabled.txt")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    rows = read_tsv(HERE / "mutants.tsv")
    if not rows:
        print("mutants: table dv/mutants/mutants.tsv is missing or empty")
        return 1
    units = set(args.only.split(",")) if args.only else enabled_units()
    selected = rows if args.all else [
        r for r in rows if any(fnmatch.fnmatch(r["unit"], pattern) for pattern in units)]
    waivers = {w["id"]: w["reason"] for w in read_tsv(HERE / "waivers.tsv")}
    proved = {p["id"]: p["proof"] for p in read_tsv(HERE / "proved.tsv")}
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    print(f"mutants: {len(selected)} of {len(rows)} rows enabled ({', '.join(sorted(units)) or 'none'})")

    table = json.loads(DURATIONS.read_text()) if DURATIONS.exists() else {}
    # longest rows first; each row's line is printed when it ends
    ordered = sorted(selected, key=lambda row: -expected_seconds(row, table))
    failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row) for row in ordered]
        for future in as_completed(futures):
            row, status, cost, log = future.result()
            line = f"{row['id']} {row['unit']}:{row['line']} {status} ({cost})"
            if status == "survived" and row["id"] in waivers:
                line += f" (waived: {waivers[row['id']]})"
            elif status == "survived" and row["id"] in proved:
                line += f" (proved equivalent: {proved[row['id']]})"
            elif status != "killed":
                failed += 1
                print(log)
            print(line)
    killed = len(selected) - failed
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
