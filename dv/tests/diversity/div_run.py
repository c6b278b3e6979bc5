import os
import subprocess
import sys
import tempfile
from pathlib import Path

from bgl_sim import build, file_list, run

HERE = Path(__file__).resolve().parent
TOP = HERE.parent / "top"

# the runner hands this process's sys.path to the simulator, so the top bench is found there too
if str(TOP) not in sys.path:
    sys.path.append(str(TOP))

NAME = "diversity/top"


def sources():
    listed = file_list("bdm.f")
    # the selector's list joins the build's own list, ahead of the top, when it is not there yet
    missing = [s for s in file_list("div.f") if s not in listed]
    top = next(i for i, s in enumerate(listed) if s.name == "bgl_bdm.sv")
    return listed[:top] + missing + listed[top:] + file_list("dv/sva/all.f")


def clean_start_seed(build_dir, first=1, tries=32):
    """First seed whose random initial state passes the evaluation at time 0.

    Some checkers sample the reset and their flags at an edge that the
    simulator sees in its first evaluation, before any clock edge has applied
    the reset, so some draws of the initial state fail there whatever the
    test does. The model is started without cocotb, which ends it right after
    that evaluation.
    """
    env = {key: value for key, value in os.environ.items() if key != "GPI_USERS"}
    with tempfile.TemporaryDirectory() as scratch:
        for seed in range(first, first + tries):
            done = subprocess.run([str(build_dir / "bgl_bdm"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                                  cwd=scratch, env=env, capture_output=True, text=True, timeout=120)
            if "Assertion failed" not in done.stdout + done.stderr:
                return seed
    raise AssertionError(f"every seed from {first} to {first + tries - 1} fails a checker at time 0")


def run_diversity_top(test_module, testcase, extra_env=None):
    """One test on the diversity build of the top level, from a random initial state that passes time 0."""
    parameters = {"NUM_PATHS": 2}
    _, build_dir = build(NAME, "bgl_bdm", sources(), parameters)
    seed = clean_start_seed(build_dir)
    if seed != 1:
        print(f"{NAME}::{testcase} runs with seed {seed}: seeds 1 to {seed - 1} fail a checker at time 0")
    run(NAME, "bgl_bdm", sources(), test_module, testcase, parameters=parameters, seed=seed, extra_env=extra_env)
