"""Run every SymbiYosys proof in dv/formal and fail unless each ends PASS or is a listed known failure."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
KNOWN_FAILURES = FORMAL / "known_failures.txt"

# a proof that runs longer than this is cut and fails
WALL_LIMIT = 900


def known_failures():
    """Proof names with the reason on the comment line above each."""
    names = {}
    reason = ""
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if line.startswith("#"):
                reason = line[1:].strip()
            elif line:
                names[line] = reason
    return names


def proofs(selected):
    """(name, sby file, task or None) for every task of every .sby file."""
    found = []
    for sby in sorted(FORMAL.glob("*.sby")):
        listing = subprocess.run(
            ["sby", "--dumptasks", sby.name], cwd=FORMAL, capture_output=True, text=True, check=True
        )
        tasks = listing.stdout.split()
        for task in tasks or [None]:
            name = sby.stem if task is None else f"{sby.stem}_{task}"
            if not selected or any(s in name for s in selected):
                found.append((name, sby, task))
    return found


def describe(sby, task):
    """Mode and depth of a task from its preprocessed configuration."""
    command = ["sby", "--dumpcfg", sby.name] + ([task] if task else [])
    config = subprocess.run(command, cwd=FORMAL, capture_output=True, text=True, check=True).stdout
    mode = re.search(r"^mode\s+(\w+)", config, re.M)
    depth = re.search(r"^depth\s+(\d+)", config, re.M)
    engine = re.search(r"^\[engines\]\s*\n\s*(\S+(?: \S+)?)", config, re.M)
    mode = mode.group(1) if mode else "?"
    engine = engine.group(1) if engine else "?"
    if mode == "prove" and engine.startswith("abc"):
        bound = "proved"
    elif mode == "prove":
        bound = f"proved (induction {depth.group(1) if depth else 20})"
    else:
        bound = f"bmc depth {depth.group(1) if depth else 20}"
    return bound, engine


def descendants(pid):
    """Every process below pid; sby starts its engines in process groups of their own."""
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    found = []
    stack = [pid]
    while stack:
        for child in children.get(stack.pop(), []):
            found.append(child)
            stack.append(child)
    return found


RUNNING = set()


def stop(signum, frame):
    for pid in list(RUNNING):
        for child in descendants(pid) + [pid]:
            try:
                os.kill(child, signal.SIGKILL)
            except ProcessLookupError:
                pass
    sys.exit(128 + signum)


def run(name, sby, task):
    workdir = BUILD / name
    command = ["sby", "-f", "-d", str(workdir), sby.name] + ([task] if task else [])
    start = time.monotonic()
    with open(BUILD / f"{name}.log", "w") as log:
        process = subprocess.Popen(
            command, cwd=FORMAL, stdout=log, stderr=subprocess.STDOUT, start_new_session=True
        )
        RUNNING.add(process.pid)
        deadline = start + WALL_LIMIT
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                for child in descendants(process.pid):
                    try:
                        os.kill(child, signal.SIGKILL)
                    except ProcessLookupError:
                        pass
                os.kill(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.2)
    RUNNING.discard(process.pid)
    wall = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    result = "TIMEOUT" if wall > WALL_LIMIT else "ERROR"
    status_file = workdir / "status"
    if status_file.exists() and status_file.read_text().split():
        result = status_file.read_text().split()[0]
    if os.waitstatus_to_exitcode(status) != 0 and result == "PASS":
        result = "ERROR"
    return name, result, wall, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("proofs", nargs="*", help="run only proofs whose name contains one of these")
    args = parser.parse_args()

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    if shutil.which("sby") is None:
        print("formal: sby missing")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    known = known_failures()
    selected = proofs(args.proofs)
    if not selected:
        print("formal: no proof selected")
        return 1

    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda p: run(*p), selected))

    failed = 0
    total_cpu = 0.0
    lines = [f"{'proof':32} {'result':8} {'bound':26} {'wall s':>7} {'cpu s':>7}"]
    for (name, sby, task), (_, result, wall, cpu) in zip(selected, results):
        bound, _ = describe(sby, task)
        total_cpu += cpu
        verdict = result
        if name in known:
            verdict = "KNOWN" if result != "PASS" else "XPASS"
        if verdict not in ("PASS", "KNOWN"):
            failed += 1
        lines.append(f"{name:32} {verdict:8} {bound:26} {wall:7.1f} {cpu:7.1f}")
    lines.append(f"total CPU time {total_cpu:.1f} s")
    for name, reason in known.items():
        if any(name == s[0] for s in selected):
            lines.append(f"known failure {name}: {reason}")
    for name in known:
        if not any(name == s[0] for s in selected) and not args.proofs:
            lines.append(f"listed known failure {name} has no proof")
            failed += 1
    summary = "\n".join(lines)
    (BUILD / "summary.txt").write_text(summary + "\n")
    print(summary)
    if failed:
        print(f"formal: {failed} proof(s) did not pass")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
