"""Apply each mutant of the enabled units to a copy of the tree and run its test.

A mutant is killed when its test fails. A mutant that does not build is
reported as such and is no kill. Survivors fail the run unless waived in
waivers.tsv (at most two, each with a reason). Every row's old text must be on
its line before any row runs, and each test that killed a row must pass once
on the unmutated tree.
"""

import argparse
import csv
import fnmatch
import json
import os
import re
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
KEEP_BUILDS = False
RELOCATE_WINDOW = 60
FIELDS = ["id", "unit", "file", "line", "old", "new", "test"]
FAILED_TEST = re.compile(r"^(?:FAILED|ERROR) (\S+::\S+)")


def read_tsv(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return [r for r in csv.DictReader(handle, delimiter="\t")]


def write_table(rows):
    with (HERE / "mutants.tsv").open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def source_lines(row):
    path = ROOT / row["file"]
    return path.read_text().splitlines() if path.exists() else None


def misplaced(rows):
    """Rows whose old text is not on their line, each with the reason."""
    faults = []
    for row in rows:
        lines = source_lines(row)
        number = int(row["line"])
        if lines is None:
            faults.append(f"{row['id']}: {row['file']} is missing")
        elif not 1 <= number <= len(lines) or lines[number - 1].strip() != row["old"]:
            faults.append(f"{row['id']}: old text is not on {row['file']}:{number}")
    return faults


def relocate(rows, ids):
    """Move each named row to the one line within the window that holds its old text."""
    failed = 0
    for row in rows:
        if row["id"] not in ids:
            continue
        ids.discard(row["id"])
        lines = source_lines(row) or []
        number = int(row["line"])
        first, last = max(1, number - RELOCATE_WINDOW), min(len(lines), number + RELOCATE_WINDOW)
        matches = [n for n in range(first, last + 1) if lines[n - 1].strip() == row["old"]]
        if len(matches) != 1:
            print(f"{row['id']}: {len(matches)} lines within {RELOCATE_WINDOW} of {row['file']}:{number} "
                  "hold the old text, row not moved")
            failed += 1
        elif matches[0] != number:
            print(f"{row['id']}: {row['file']} line {number} moved to {matches[0]}")
            row["line"] = str(matches[0])
    for name in sorted(ids):
        print(f"{name}: no such row")
        failed += 1
    write_table(rows)
    return 1 if failed else 0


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


def run_pytest(arguments, cwd, env, log):
    """Exit code, CPU seconds of the whole process tree and whether the time limit ended it."""
    with open(log, "w") as out:
        test = subprocess.Popen([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider"] + arguments,
                                cwd=cwd, env=env, stdout=out, stderr=subprocess.STDOUT)
        expired = threading.Event()

        def stop():
            expired.set()
            test.kill()

        timer = threading.Timer(TIMEOUT_SECONDS, stop)
        timer.start()
        # wait4 rather than wait, for the CPU time of the children too
        _, code, usage = os.wait4(test.pid, 0)
        timer.cancel()
    return os.waitstatus_to_exitcode(code), usage.ru_utime + usage.ru_stime, expired.is_set()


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
    index = int(row["line"]) - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    # a build that fails leaves a marker in its folder (bgl_sim.BUILD_FAILED), so it is never taken for a kill
    log = work / "pytest.log"
    code, cpu, expired = run_pytest(["-x"] + row["test"].split(), work, row_environment(), log)
    text = log.read_text()
    cost = f"{time.monotonic() - start:.0f} s, {cpu:.0f} CPU-s"
    if expired:
        status = f"timed out after {TIMEOUT_SECONDS} s"
    elif any((work / "build").rglob(BUILD_FAILED)):
        status = "does not build"
    else:
        status = "killed" if code != 0 else "survived"
    killer = None
    if status == "killed":
        failures = [m.group(1) for m in map(FAILED_TEST.match, text.splitlines()) if m]
        if failures:
            killer = failures[0]
        else:
            status = "killed, but no failed test found in the log"
    if not KEEP_BUILDS:
        # a row's copy and build take a few hundred MB; only its log is kept
        for entry in work.iterdir():
            if entry != log:
                shutil.rmtree(entry) if entry.is_dir() else entry.unlink()
    return row, status, cost, text[-2000:], killer


def run_unmutated(test):
    """One run of a killing test on the tree itself, which must pass."""
    start = time.monotonic()
    log = WORK / "unmutated" / (re.sub(r"[^\w.-]+", "_", test) + ".log")
    log.parent.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ)
    env.pop("BGL_TIMES", None)
    code, cpu, expired = run_pytest([test], ROOT, env, log)
    return test, code == 0 and not expired, time.monotonic() - start, cpu, log.read_text()[-2000:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ci", action="store_true", help="run the rows of the enabled units")
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--only", help="comma-separated unit globs to run instead of enabled.txt")
    parser.add_argument("--rows", help="comma-separated row ids to run instead of enabled.txt")
    parser.add_argument("--relocate", help="comma-separated row ids whose old text has moved; "
                        f"each takes the one line within {RELOCATE_WINDOW} lines that holds it")
    parser.add_argument("--keep", action="store_true", help="keep each row's copied tree and build")
    args = parser.parse_args()
    global KEEP_BUILDS
    KEEP_BUILDS = args.keep
    sys.stdout.reconfigure(line_buffering=True)

    rows = read_tsv(HERE / "mutants.tsv")
    if not rows:
        print("mutants: table dv/mutants/mutants.tsv is missing or empty")
        return 1
    if args.relocate:
        return relocate(rows, set(args.relocate.split(",")))

    # every row on its line
    faults = misplaced(rows)
    if faults:
        print("\n".join(faults))
        print(f"mutants: {len(faults)} rows off their lines; move them with run_mutants.py --relocate ID,...")
        return 1

    units = set(args.only.split(",")) if args.only else enabled_units()
    if args.rows:
        units = {"rows " + args.rows}
        selected = [r for r in rows if r["id"] in args.rows.split(",")]
        unknown = set(args.rows.split(",")) - {r["id"] for r in selected}
        if unknown:
            print(f"mutants: no such rows {', '.join(sorted(unknown))}")
            return 1
    elif args.all:
        selected = rows
    else:
        selected = [r for r in rows if any(fnmatch.fnmatch(r["unit"], pattern) for pattern in units)]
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
    killers = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row) for row in ordered]
        for future in as_completed(futures):
            row, status, cost, log, killer = future.result()
            if killer:
                killers.setdefault(killer, []).append(row["id"])
            line = f"{row['id']} {row['unit']}:{row['line']} {status} ({cost})"
            if status == "survived" and row["id"] in waivers:
                line += f" (waived: {waivers[row['id']]})"
            elif status == "survived" and row["id"] in proved:
                line += f" (proved equivalent: {proved[row['id']]})"
            elif status != "killed":
                failed += 1
                print(log)
            print(line)
    # a kill counts only if the test that failed passes on the unmutated tree
    total = 0.0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, passed, seconds, cpu, log in pool.map(run_unmutated, sorted(killers)):
            total += cpu
            if not passed:
                failed += len(killers[test])
                print(log)
            print(f"unmutated {test} {'passed' if passed else 'FAILED'} ({seconds:.0f} s, {cpu:.0f} CPU-s), "
                  f"the kill of {', '.join(sorted(killers[test]))}")
    print(f"mutants: {len(killers)} killing tests run on the unmutated tree in {total:.0f} CPU-s")
    print(f"mutants: {len(selected) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
