import sys
from pathlib import Path

import pytest

from top_run import run_top

HERE = Path(__file__).resolve().parent
DC_LINE = HERE / "bdm_dc_line.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402

# about 17,000 symbols each; conftest.py keeps all but five of them to make regress
SINGLE = ["line_qpsk_p1_s11", "line_qpsk_m1_s12", "line_qpsk_p2_s13", "line_qpsk_96_p1_s14", "line_qpsk_24_m1_s15",
          "line_bpsk_p1_s16", "line_8psk_p1_s17", "control_qpsk_dc_s21", "control_qpsk_p5e5_s22",
          "control_qpsk_between_s23", "control_qpsk_held_p1_s24"]
DIVERSITY = ["line_qpsk_p1_s11", "line_qpsk_m1_s12"]


@pytest.mark.parametrize("testcase", SINGLE)
def test_dc_line(testcase):
    run_top(DC_LINE, testcase)


# both paths take the same samples
@pytest.mark.parametrize("testcase", DIVERSITY)
def test_dc_line_diversity(testcase):
    run_diversity_top(DC_LINE, testcase, extra_env={"BGL_NUM_PATHS": "2"})
