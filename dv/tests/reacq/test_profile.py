import subprocess
from pathlib import Path

import pytest

from bgl_sim import MODELS, file_list, run

HERE = Path(__file__).resolve().parent
PROFILES = ["profile_clock_py_held", "profile_clock_gpi_held", "profile_clock_py_samples", "profile_clock_gpi_samples",
            "profile_bench_held", "profile_bench_traffic", "profile_bench_traffic_unpack_watch",
            "profile_bench_traffic_field_watch"]


def run_single(testcase):
    return run("top", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "profile_cocotb.py", testcase,
               parameters={"NUM_PATHS": 1})


# run time of the whole block under cocotb, in the profile of the test plan
@pytest.mark.target
@pytest.mark.parametrize("testcase", PROFILES)
def test_profile(testcase):
    run_single(testcase)


# the same model in a plain clock loop, linked with the objects of the top build
@pytest.mark.target
@pytest.mark.parametrize("samples", [0, 1])
def test_profile_model_loop(samples):
    run_single(PROFILES[0])
    build_dir = MODELS / "top"
    include = Path(subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True,
                                  check=True).stdout.strip()) / "include"
    binary = build_dir / "model_loop"
    objects = [build_dir / "Vtop__ALL.a"] + [build_dir / f"{name}.o" for name in
                                             ("verilated", "verilated_dpi", "verilated_vpi", "verilated_threads")]
    compile_command = ["g++", "-O2", "-std=c++17", f"-I{include}", f"-I{include / 'vltstd'}", f"-I{build_dir}",
                       str(HERE / "model_loop.cpp")] + [str(o) for o in objects]
    subprocess.run(compile_command + ["-lpthread", "-ldl", "-o", str(binary)], check=True)
    done = subprocess.run([str(binary), "40000", str(samples)], capture_output=True, text=True, timeout=600)
    print(done.stdout)
    assert done.returncode == 0 and "cycles per CPU second" in done.stdout, done.stdout + done.stderr
