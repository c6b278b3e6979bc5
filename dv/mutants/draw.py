"""Draw mutant lines once with shuf and pick each fault from a fixed operator list.

Appends rows to mutants.tsv; existing rows are never changed. Half of the new
rows are drawn from control lines (conditions, states, handshakes, counters)
and half from the other lines.
"""

import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "old", "new", "test"]

# fixed operator list, tried in this order; the first that matches is applied
# at its first occurrence in the line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<=\w)\s-\s(?=\w)", " + "),
    (r"\^", "&"),
    (r"(?<![&])&(?![&])", "|"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"<<", ">>"),
    (r">>>", "<<<"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|enable|count|pending|lock|last|first|busy|start|done|restart|hold)\w*", re.I)


def candidate_lines(files):
    lines = []
    for path in files:
        in_comment = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0].strip()
            if not code or code.startswith(("module", "import", "input", "output", "parameter", "localparam", "typedef", "`")):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL.search(code) else "data"
                    lines.append((kind, path, number, text, pattern, replacement))
                    break
    return lines


def shuf(items, count, seed_file):
    if not items:
        return []
    text = "\n".join(str(i) for i in range(len(items)))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input=text, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", required=True, help="comma-separated unit=tests pairs; unit globs joined by +, tests are pytest node ids separated by spaces")
    parser.add_argument("--seed-file", default=str(Path(__file__)))
    args = parser.parse_args()

    tests = {}
    files = []
    for item in args.units.split(","):
        unit, test = item.split("=", 1)
        for pattern in unit.split("+"):
            for path in sorted(ROOT.glob(f"rtl/**/{pattern}.sv")):
                # generated constant tables are not hand-written logic
                if re.search(r"(table|rom|twiddle_pkg)$", path.stem):
                    continue
                files.append(path)
                tests[path] = test

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows}

    pool = [c for c in candidate_lines(files) if (str(c[1].relative_to(ROOT)), str(c[2])) not in taken]
    control = [c for c in pool if c[0] == "control"]
    data = [c for c in pool if c[0] == "data"]
    picked = shuf(control, args.count // 2, args.seed_file) + shuf(data, args.count - args.count // 2, args.seed_file)

    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for kind, path, number, text, pattern, replacement in picked:
        old = text.strip()
        new = re.sub(pattern, replacement, old, count=1)
        rows.append({
            "id": f"M{next_id:02d}",
            "unit": path.stem,
            "file": str(path.relative_to(ROOT)),
            "line": str(number),
            "old": old,
            "new": new,
            "test": tests[path],
        })
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
