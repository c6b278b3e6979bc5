import sys
from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "diversity"))

from div_run import run_diversity_top  # noqa: E402

# about a minute or less each, in make test
SHORT = ["trust_wrong_line", "trust_noise_at_tunnel_mouth", "trust_lock_drop", "trust_carrier_change"]
# each runs two gaps of 1.5 s or 2 s, 3,000,000 or 4,000,000 cycles of ticks, so they are targets
LONG = ["trust_second_gap_after_30ms", "trust_two_long_gaps_stress", "trust_two_tunnels_20ms",
        "trust_two_tunnels_unwritten"]


def run_single(testcase):
    run("top", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "trust_cocotb.py", testcase,
        parameters={"NUM_PATHS": 1})


@pytest.mark.parametrize("testcase", SHORT)
def test_trust(testcase):
    run_single(testcase)


@pytest.mark.parametrize("testcase", SHORT)
def test_trust_diversity(testcase):
    run_diversity_top(HERE / "trust_cocotb.py", f"{testcase}_staggered")


@pytest.mark.target
@pytest.mark.parametrize("testcase", LONG)
def test_trust_long(testcase):
    run_single(testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", LONG)
def test_trust_long_diversity(testcase):
    run_diversity_top(HERE / "trust_cocotb.py", f"{testcase}_staggered")
