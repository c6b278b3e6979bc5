"""Merge the coverage data of a test run and check it against the targets and the test plan.

Run after `make test` or `make regress` (`make coverage`). It fails on
missing or empty data, a line it cannot parse, a plan cover point that was
not hit, and the whole block or a unit under 90 % of lines or branches,
unless dv/coverage_known.txt lists the miss.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from bgl_sim import file_list

ROOT = Path(__file__).resolve().parents[1]
TARGET = 90.0

# units of the block, by file name; the first match wins
UNITS = [
    ("ingest", ["rtl/path/bgl_ingest*.sv"]),
    ("derotator", ["rtl/path/bgl_derot*.sv", "rtl/path/bgl_cos_rom.sv"]),
    ("matched_filter", ["rtl/path/bgl_matched_filter.sv", "rtl/path/bgl_mf_coeff_table.sv",
                        "rtl/path/bgl_fir_rail.sv"]),
    ("frequency_search", ["rtl/path/bgl_fft256*.sv", "rtl/path/bgl_freq_*.sv", "rtl/path/bgl_seq_*.sv",
                          "rtl/path/bgl_search_ctrl.sv"]),
    ("acquisition_control", ["rtl/path/bgl_acq_*.sv"]),
    ("offset_store", ["rtl/path/bgl_offset_store.sv", "rtl/path/bgl_store_limit.sv", "rtl/top/bgl_regs_store.sv"]),
    ("timing", ["rtl/path/bgl_timing_*.sv"]),
    ("interpolator", ["rtl/path/bgl_interpolator.sv", "rtl/path/bgl_farrow_rail.sv"]),
    ("carrier", ["rtl/path/bgl_crec_*.sv", "rtl/path/bgl_carrier_rec.sv", "rtl/common/bgl_cordic.sv"]),
    ("demapper", ["rtl/path/bgl_demap*.sv"]),
    ("frame_sync", ["rtl/path/bgl_frame_*.sv", "rtl/path/bgl_golay_dec.sv", "rtl/path/bgl_uw_corr.sv"]),
    ("path", ["rtl/path/bgl_demod_path.sv"]),
    ("selector", ["rtl/decode/bgl_div_select*.sv"]),
    ("deinterleaver", ["rtl/decode/bgl_deinterleaver*.sv"]),
    ("rs_decoder", ["rtl/decode/bgl_rs_*.sv", "rtl/common/bgl_gf256_mul.sv"]),
    ("registers", ["rtl/top/*.sv"]),
    ("common", ["rtl/common/*.sv"]),
]

# expression-level branches carry no lines of their own
EXPRESSION_BRANCHES = {"cond_then", "cond_else"}


class ReportError(Exception):
    pass


def unit_of(path):
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(path, pattern) for pattern in patterns):
            return unit
    raise ReportError(f"{path} belongs to no unit of the report")


def relative(path, root=ROOT):
    # The builds name their sources relative to their own folder inside the tree (bgl_sim), so
    # dropping the leading ../ gives the name from the root whatever the depth of the folder.
    resolved = Path(path)
    if not resolved.is_absolute():
        parts = resolved.parts
        while parts and parts[0] == "..":
            parts = parts[1:]
        return str(Path(*parts)) if parts else str(resolved)
    try:
        return str(resolved.resolve().relative_to(root))
    except ValueError:
        return str(resolved)


def merge(data, merged):
    files = sorted(data.glob("*.dat"))
    if not files:
        raise ReportError(f"no coverage data in {data} (run make test with BGL_COVERAGE=1)")
    for path in files:
        text = path.read_text(errors="replace")
        if not text.startswith("# SystemC::Coverage") or "\nC '" not in text:
            raise ReportError(f"{path.name} is empty or not coverage data")
    merged.parent.mkdir(parents=True, exist_ok=True)
    merged.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in files],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise ReportError(f"verilator_coverage --write failed: {result.stderr.strip()[-500:]}")
    return len(files)


POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


def parse(merged, root):
    points = []
    for number, line in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise ReportError(f"{merged.name}:{number}: line not understood: {line[:120]!r}")
        fields = {}
        for field in match["key"].split("\x01"):
            if not field:
                continue
            name, separator, value = field.partition("\x02")
            if not separator:
                raise ReportError(f"{merged.name}:{number}: field not understood: {field[:60]!r}")
            fields[name] = value
        for name in ("f", "l", "t", "page"):
            if name not in fields:
                raise ReportError(f"{merged.name}:{number}: point without '{name}': {line[:120]!r}")
        fields["count"] = int(match["count"])
        fields["file"] = relative(fields["f"], root)
        points.append(fields)
    if not points:
        raise ReportError(f"{merged.name} holds no coverage points")
    return points


def line_span(point):
    text = point.get("S", "")
    if not text:
        return []
    spans = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        spans += range(int(first), int(last or first) + 1)
    return spans


def read_exclusions(path):
    exclusions = []
    if not path.exists():
        return exclusions
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
        if not match:
            raise ReportError(f"{path.name}:{number}: expected 'rtl/FILE.sv:LINE[-LINE] reason': {line!r}")
        first = int(match[2])
        exclusions.append({"file": match[1], "lines": range(first, int(match[3] or first) + 1),
                           "reason": match[4], "used": False, "where": f"{path.name}:{number}"})
    return exclusions


def read_known(path):
    known = {"point": {}, "unit": {}}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        kind, _, name = parts[0].partition(" ")
        if kind not in known or not name or len(parts) != 3 or not parts[1] or not parts[2]:
            raise ReportError(f"{path.name}:{number}: expected 'point|unit NAME | figure | reason': {line!r}")
        known[kind][name.strip()] = (parts[1], parts[2])
    return known


def read_plan(path):
    """Cover point names of the tables in the test plan's Cover points section, in the order given."""
    if not path.exists():
        raise ReportError(f"{path} is missing")
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", path.read_text(),
                        flags=re.MULTILINE | re.DOTALL)
    if not section:
        raise ReportError(f"{path} has no Cover points section")
    names = re.findall(r"^\s*\* - ``([A-Za-z_][\w.]*)``", section[1], flags=re.MULTILINE)
    if not names:
        raise ReportError(f"{path} lists no cover points")
    return names


def code_figures(points, exclusions):
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    for point in points:
        if not point["file"].startswith("rtl/") or point["t"] not in ("line", "branch"):
            continue
        excluded = [e for e in exclusions if e["file"] == point["file"] and int(point["l"]) in e["lines"]]
        for exclusion in excluded:
            exclusion["used"] = True
        if excluded:
            continue
        if point["t"] == "branch":
            key = (point["l"], point.get("n", ""), point.get("o", ""))
            branches[point["file"]][key] += point["count"]
        if point.get("o") not in EXPRESSION_BRANCHES:
            for number in line_span(point):
                lines[point["file"]][number] += point["count"]
    files = sorted(set(lines) | set(branches))
    missed = {name: (sorted(n for n, c in lines[name].items() if not c),
                     sorted(f"{line}:{kind}" for (line, _, kind), c in branches[name].items() if not c))
              for name in files}
    figures = {}
    for name in files:
        figures[name] = (sum(1 for c in lines[name].values() if c), len(lines[name]),
                         sum(1 for c in branches[name].values() if c), len(branches[name]))
    return figures, missed


def cover_name(point):
    """A cover property is named by its checker instance and label, whatever the hierarchy above."""
    scopes = point.get("h", "").split(".")
    checkers = [scope for scope in scopes[:-1] if scope.startswith("u_")]
    if not checkers or not point.get("o"):
        raise ReportError(f"cover property without a checker instance or label: {point.get('h')!r}")
    return f"{checkers[-1]}.{point['o']}"


def cover_points(points):
    counts = defaultdict(int)
    for point in points:
        if not point["file"].startswith("dv/sva/"):
            continue
        if point["t"] == "user":
            counts[cover_name(point)] += point["count"]
        elif point["t"] == "covergroup":
            counts[point.get("h", "")] += point["count"]
    return counts


def spans(numbers):
    parts = []
    for number in numbers:
        if parts and parts[-1][1] == number - 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in parts)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, default=ROOT / "build" / "coverage" / "data")
    parser.add_argument("--merged", type=Path, default=ROOT / "build" / "coverage" / "merged.dat")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    parser.add_argument("--known", type=Path, default=ROOT / "dv" / "coverage_known.txt")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc" / "test_plan.rst")
    parser.add_argument("--files", action="store_true", help="print the figures of every RTL file")
    parser.add_argument("--missed", action="store_true", help="print the lines and branches not hit")
    parser.add_argument("--root", type=Path, default=ROOT, help="tree whose builds wrote the data")
    args = parser.parse_args()

    failures = []
    try:
        runs = merge(args.data, args.merged)
        points = parse(args.merged, args.root.resolve())
        exclusions = read_exclusions(args.exclusions)
        known = read_known(args.known)
        plan = read_plan(args.plan)
        figures, missed = code_figures(points, exclusions)
        counts = cover_points(points)
        units = defaultdict(lambda: [0, 0, 0, 0])
        for name, figure in figures.items():
            unit = units[unit_of(name)]
            for index in range(4):
                unit[index] += figure[index]
    except ReportError as error:
        print(f"coverage: {error}")
        return 1

    print(f"coverage: {runs} runs merged into {relative(args.merged)}")
    for exclusion in exclusions:
        if not exclusion["used"]:
            failures.append(f"exclusion {exclusion['where']} matches no coverage point")

    # LINES AND BRANCHES
    whole = [sum(unit[index] for unit in units.values()) for index in range(4)]
    rows = [(unit, units[unit]) for unit, _ in UNITS if unit in units] + [("whole", whole)]
    if args.files:
        rows = [(name, figure) for name, figure in sorted(figures.items())] + rows
    print(f"{'unit or file':44} {'lines':>16} {'branches':>16}")
    for name, (lines_hit, lines_total, branches_hit, branches_total) in rows:
        line_figure = percent(lines_hit, lines_total)
        branch_figure = percent(branches_hit, branches_total)
        status = ""
        if name.startswith("rtl/"):
            pass
        elif line_figure < TARGET or branch_figure < TARGET:
            if name in known["unit"]:
                status = f"known miss: {known['unit'][name][1]}"
            else:
                status = "UNDER TARGET"
                failures.append(f"unit {name}: lines {line_figure:.1f} %, branches {branch_figure:.1f} %")
        print(f"{name:44} {lines_hit:5}/{lines_total:5} {line_figure:5.1f} % "
              f"{branches_hit:5}/{branches_total:5} {branch_figure:5.1f} %  {status}".rstrip())
    if args.missed:
        for name, (lines, branches) in sorted(missed.items()):
            if lines or branches:
                print(f"{name}: lines {spans(lines)}; branches {' '.join(branches)}")
    design = sorted({relative(path) for path in file_list("bdm.f")})
    silent = [name for name in design if name not in figures]
    for unit in sorted({unit_of(name) for name in design} - set(units)):
        failures.append(f"unit {unit} has no coverage point in any build of the run")
    if silent:
        print(f"files with no line or branch point (no procedural code, or in no build): {', '.join(silent)}")
    for name in known["unit"]:
        if name not in units and name != "whole":
            failures.append(f"{args.known.name} lists unit {name}, which the report does not have")

    # COVER POINTS
    print(f"cover points: {len(plan)} in the plan, {sum(1 for n in plan if counts.get(n))} hit")
    for name in plan:
        count = counts.get(name)
        if count is None:
            failures.append(f"cover point {name} is in the plan but in no build of the run")
            print(f"  {name:60} not built")
        elif count == 0:
            if name in known["point"]:
                print(f"  {name:60} known miss: {known['point'][name][1]}")
            else:
                failures.append(f"cover point {name} not hit")
                print(f"  {name:60} NOT HIT")
    for name in sorted(set(counts) - set(plan)):
        failures.append(f"cover point {name} is not in the test plan")
    for name in known["point"]:
        if name not in plan:
            failures.append(f"{args.known.name} lists point {name}, which is not in the test plan")
        elif counts.get(name):
            print(f"  {name:60} listed as a known miss but hit {counts[name]} times")

    for failure in failures:
        print(f"coverage: FAIL {failure}")
    print(f"coverage: {'failed' if failures else 'passed'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
