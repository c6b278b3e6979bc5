"""Verilator build and cocotb run used by every pytest entry point."""

import fcntl
import json
import os
import resource
import shutil
import time
from pathlib import Path

import pytest
from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[1]
BUILD = ROOT / "build"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"

# warnings are lint's business; the simulator build only stops on errors
VERILATOR_ARGS = [
    "--assert",
    "--timing",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O2",
]


# The whole block makes public only the signals its benches read, listed in a control file,
# instead of every signal (--public-flat-rw). Every public signal keeps Verilator from optimizing
# it, and the whole block ran about six times slower with all of them public. The units keep every
# signal public, because their benches reach into submodules and the random initial state of a
# model changes with its set of variables.
PUBLIC_SIGNALS = {"bgl_bdm": ROOT / "dv" / "tests" / "top" / "bgl_bdm_public.vlt"}

# make jobs of one model's C++ compile
BUILD_JOBS = int(os.environ.get("BGL_BUILD_JOBS", "4"))

# left in a build folder whose Verilator or C++ step failed; run_mutants.py reads it
BUILD_FAILED = ".build_failed"
# line, branch and cover-point data of every run, read by dv/coverage_report.py
COVERAGE = os.environ.get("BGL_COVERAGE", "0") == "1"
COVERAGE_DATA = BUILD / "coverage" / "data"
# Coverage puts a counter in every branch of the combinational logic, which Verilator otherwise
# emits as a few functions of over 10,000 lines each. gcc took over ten minutes on each of those
# at -Os, so the functions and files are split small enough for the parallel make.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--output-split", "3000", "--output-split-cfuncs", "500"]

# Instrumented models are kept apart from plain ones, so switching between the two never
# recompiles a model or links it with run-time objects built for the other.
MODELS = BUILD / "coverage" if COVERAGE else BUILD


class _Verilator(Verilator):
    """The cocotb Verilator runner, with the make jobs above and ccache when it is installed.

    ccache keeps the run-time library and every model file whose text did not
    change, so the builds of one configuration in the tests and in the mutant
    copies compile only what differs. BGL_CCACHE=0 turns it off.
    """

    def _build_command(self):
        verilate, make = super()._build_command()
        if self.hdl_toplevel in PUBLIC_SIGNALS:
            public = str(PUBLIC_SIGNALS[self.hdl_toplevel])
            verilate = [arg for arg in verilate if arg != "--public-flat-rw"] + [public]
        # Sources and include folders are named relative to the build folder, because Verilator writes
        # their names into the model text. A mutant copy then produces the tree's text for every
        # file the mutant did not change, and ccache serves those files.
        verilate = [_relative_to(arg, self.build_dir) for arg in verilate]
        make = [make[0], "-j", str(BUILD_JOBS)] + make[3:]
        if shutil.which("ccache") and os.environ.get("BGL_CCACHE", "1") != "0":
            make.append("OBJCACHE=ccache")
            self.env.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
            self.env.setdefault("CCACHE_BASEDIR", str(ROOT))
        return [verilate, make]


def _relative_to(arg, build_dir):
    flag = "-I" if arg.startswith("-I") else ""
    path = Path(arg[len(flag):])
    if not path.is_absolute() or ROOT not in path.parents or BUILD in path.parents:
        return arg
    return flag + os.path.relpath(path, build_dir)


def file_list(name):
    """Sources of an .f list; a bare name is under rtl/, a path is from the root.

    Entries are paths relative to the repository root, and "-f name" nests.
    """
    path = ROOT / name if "/" in name else ROOT / "rtl" / name
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += file_list(line[3:].strip())
        else:
            sources.append(ROOT / line)
    return sources


def known_failures():
    names = set()
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.split("#")[0].strip()
            if line:
                names.add(line)
    return names


def build(name, toplevel, sources, parameters=None, defines=None, extra_args=()):
    runner = _Verilator()
    build_dir = MODELS / name
    build_dir.mkdir(parents=True, exist_ok=True)
    _wait_for_origin(name)
    # tests of one build may run in parallel workers; one of them builds at a time
    with open(build_dir / ".lock", "w") as lock:
        start = time.monotonic()
        fcntl.flock(lock, fcntl.LOCK_EX)
        locked = time.monotonic()
        cpu = child_cpu_seconds()
        (build_dir / BUILD_FAILED).unlink(missing_ok=True)
        try:
            _build(runner, build_dir, toplevel, sources, parameters, defines, extra_args)
        except (RuntimeError, SystemExit) as error:
            (build_dir / BUILD_FAILED).write_text(f"{error}\n")
            raise
        record_time("build", time.monotonic() - locked, build=name, waited=locked - start,
                    cpu=child_cpu_seconds() - cpu)
    return runner, build_dir


def _wait_for_origin(name):
    """In a mutant copy, wait until the tree's own build of this configuration is done.

    Its object files are then in ccache, and the copy compiles only the files
    that the mutant changed. BGL_ORIGIN_BUILD names the tree's build folder.
    """
    origin = os.environ.get("BGL_ORIGIN_BUILD")
    if not origin or Path(origin).resolve() == BUILD:
        return
    path = Path(origin) / MODELS.relative_to(BUILD) / name / ".lock"
    if path.exists():
        with open(path) as lock:
            fcntl.flock(lock, fcntl.LOCK_SH)


def child_cpu_seconds():
    """User and system time of the finished child processes, the compiler and simulator runs."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def record_time(step, seconds, test=None, **fields):
    """Append one time of a test, by default the current one, to the file named by BGL_TIMES.

    dv/tests/durations.py reads the file.
    """
    path = os.environ.get("BGL_TIMES")
    if not path:
        return
    test = test or os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0]
    record = {"test": test, "step": step, "seconds": round(seconds, 2)}
    record.update({key: round(value, 2) if isinstance(value, float) else value for key, value in fields.items()})
    with open(path, "a") as out:
        out.write(json.dumps(record) + "\n")


def _build(runner, build_dir, toplevel, sources, parameters, defines, extra_args):
    runner.build(
        sources=[str(s) for s in sources],
        includes=[str(ROOT / "rtl" / "common")],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_args=VERILATOR_ARGS + (COVERAGE_ARGS if COVERAGE else []) + list(extra_args),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )


def coverage_file(name, testcase, seed):
    """Data file of one run, or None with coverage off.

    Each run writes its own file, so parallel workers never share one.
    """
    if not COVERAGE:
        return None
    stem = f"{name.replace('/', '.')}__{testcase}__{seed}"
    return COVERAGE_DATA / f"{stem}.dat"


def run(name, toplevel, sources, test_module, testcase, parameters=None,
        defines=None, seed=1, extra_env=None, extra_args=()):
    """Build once per name, run one cocotb test, fail pytest on failure.

    A test listed in dv/known_failures.txt that fails is reported as xfail,
    so the failure stays visible without failing CI.
    """
    runner, build_dir = build(name, toplevel, sources, parameters, defines, extra_args)
    env = {
        "PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(Path(test_module).parent)]),
        # rewriting every imported file breaks galois's compiled functions
        "COCOTB_REWRITE_ASSERTION_FILES": f"{Path(test_module).stem}.py",
    }
    env.update(extra_env or {})
    results = build_dir / f"results_{testcase}.xml"
    results.unlink(missing_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    coverage = coverage_file(name, testcase, seed)
    test_args = []
    if coverage:
        coverage.parent.mkdir(parents=True, exist_ok=True)
        coverage.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage}")
        # Verilator otherwise writes one point for all instances of a module under a hierarchy with
        # wildcards, which cannot name the checker instance of a cover point.
        test_args.append("--coverage-per-instance")
    start = time.monotonic()
    cpu = child_cpu_seconds()
    try:
        runner.test(
            test_module=Path(test_module).stem,
            hdl_toplevel=toplevel,
            testcase=testcase,
            seed=seed,
            build_dir=build_dir,
            test_dir=build_dir / f"run_{testcase}",
            plusargs=plusargs,
            test_args=test_args,
            extra_env=env,
            results_xml=str(results),
        )
    except SystemExit:
        # the runner exits on a failed test under pytest; the results file says which
        pass
    except RuntimeError:
        # the simulator itself exited with an error, e.g. a checker's $stop; the missing results
        # file below fails the test unless it is a listed known failure
        pass
    record_time("run", time.monotonic() - start, build=name, cpu=child_cpu_seconds() - cpu)
    known = f"{name}::{testcase}" in known_failures()
    if not results.exists():
        # a checker that stops the simulation leaves no results file
        if coverage:
            coverage.unlink(missing_ok=True)
        if known:
            pytest.xfail(f"listed known failure {name}::{testcase}: the simulation stopped with no results")
        pytest.fail(f"{name}::{testcase}: the simulation left no results")
    total, failed = get_results(results)
    if coverage and (failed or total == 0):
        # a failed run counts for no coverage, listed known failures included
        coverage.unlink(missing_ok=True)
    elif coverage and not coverage.exists():
        pytest.fail(f"{name}::{testcase}: coverage is on but the simulation wrote no {coverage.name}")
    if failed or total == 0:
        if known:
            pytest.xfail(f"listed known failure {name}::{testcase}")
        pytest.fail(f"{name}::{testcase}: {failed} of {total} cocotb tests failed")
    if known:
        print(f"{name}::{testcase} is listed as a known failure but passed")
