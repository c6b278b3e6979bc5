"""Write durations.json from the times of a test run.

make test and make regress leave their times in build/test_times.jsonl, and
`python dv/tests/durations.py build/test_times.jsonl` turns them into the
table. Builds and simulations are entered by their CPU seconds, and the
entries of tests that the run did not reach are kept.
"""

import json
import sys
from pathlib import Path

TABLE = Path(__file__).with_name("durations.json")


def dump(table):
    # one line a build or test, so a new table reads well in a diff
    parts = []
    for key in ("builds", "tests"):
        lines = [f"  {json.dumps(name)}: {json.dumps(value)}" for name, value in table[key].items()]
        parts.append(f' "{key}": {{\n' + ",\n".join(lines) + "\n }")
    return "{\n" + ",\n".join(parts) + "\n}\n"


def main(paths):
    builds = {}
    tests = {}
    for path in paths:
        for line in Path(path).read_text().splitlines():
            record = json.loads(line)
            test = record["test"]
            entry = tests.setdefault(test, {"build": None, "call": 0.0, "setup": 0.0, "cpu": None})
            if record["step"] == "call":
                entry["call"] = record["seconds"]
                continue
            entry["build"] = record["build"]
            if record["step"] == "build":
                entry["setup"] += record["seconds"] + record["waited"]
                seconds = record.get("cpu", record["seconds"])
                builds[record["build"]] = max(builds.get(record["build"], 0.0), seconds)
            elif record["step"] == "run" and "cpu" in record:
                entry["cpu"] = record["cpu"]

    # A test's own time is its simulation's CPU time where it was recorded, as a loaded machine
    # stretches wall times unevenly; otherwise its call time less the build it did or waited for.
    def seconds(entry):
        own = entry["cpu"] if entry["cpu"] is not None else entry["call"] - entry["setup"]
        return round(max(own, 0.1), 1)

    # a run of part of the suite keeps the entries it did not measure
    table = json.loads(TABLE.read_text()) if TABLE.exists() else {"builds": {}, "tests": {}}
    table["builds"].update({name: round(seconds, 1) for name, seconds in builds.items()})
    table["tests"].update({test: {"build": entry["build"], "seconds": seconds(entry)}
                           for test, entry in tests.items() if test})
    table = {key: dict(sorted(table[key].items())) for key in ("builds", "tests")}
    TABLE.write_text(dump(table))
    print(f"{TABLE}: {len(table['tests'])} tests, {len(table['builds'])} builds")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
