import json
import os
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

DURATIONS = Path(__file__).with_name("durations.json")

# a test missing from the table counts as this long, so a new test starts early
UNKNOWN_SECONDS = 60.0


def pytest_addoption(parser):
    parser.addoption("--longest-first", action="store_true",
                     help="start the slowest builds and the longest tests first (durations.json); "
                          "with xdist use --dist load --maxschedchunk 1")


def pytest_collection_modifyitems(config, items):
    if not config.getoption("longest_first"):
        return
    table = json.loads(DURATIONS.read_text()) if DURATIONS.exists() else {"builds": {}, "tests": {}}
    known = table["tests"]
    builds = table["builds"]

    def seconds(item):
        return known.get(item.nodeid, {}).get("seconds", UNKNOWN_SECONDS)

    # the longest test of each build goes first, so every build starts at once
    first = {}
    for item in items:
        name = known.get(item.nodeid, {}).get("build")
        if name and (name not in first or seconds(item) > seconds(first[name])):
            first[name] = item
    openers = sorted(first.values(), key=lambda item: -(builds.get(known[item.nodeid]["build"], 0.0) + seconds(item)))
    opened = {item.nodeid for item in openers}
    order = openers + sorted((item for item in items if item.nodeid not in opened), key=lambda item: -seconds(item))

    # xdist hands each worker two tests at the start and runs the first of them;
    # place the leading tests so that the first ones started are the first in order
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
    if 1 < workers and 2 * workers <= len(order):
        head = order[: 2 * workers]
        order[: 2 * workers] = [head[index // 2 + (index % 2) * workers] for index in range(2 * workers)]
    items[:] = order


def pytest_runtest_logreport(report):
    # whole test times for dv/tests/durations.py, written where the test ran and not again by the xdist controller
    if report.when == "call" and os.environ.get("BGL_TIMES") and not hasattr(report, "node"):
        from bgl_sim import record_time
        record_time("call", report.duration, test=report.nodeid)
