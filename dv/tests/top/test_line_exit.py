import sys
from pathlib import Path

import pytest

from top_run import run_top

HERE = Path(__file__).resolve().parent
CASES = HERE / "bdm_line_exit.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402

# about 10 to 20 s of simulation each
WRONG_LINE = [
    "wrong_line_p0086_s1",
    "wrong_line_p0086_s3",
    "wrong_line_m0884",
    "wrong_line_p0393",
    "wrong_line_p0880",
]

WRONG_LINE_DIVERSITY = [
    "wrong_line_p0086_s1",
    "wrong_line_m0884",
]

NOISE_LINE = [
    "noise_two_frames_s12",
    "noise_two_frames_s14",
    "noise_two_frames_s16",
    "noise_two_frames_restart_s12",
    "noise_two_frames_restart_s14",
    "noise_two_frames_restart_s15",
    "noise_two_frames_restart_s16",
    "noise_reset_frames_s11",
    "noise_reset_frames_s26",
]

LONG_FADE = [
    "long_fade_s31",
    "long_fade_s33",
    "long_fade_s40",
    "long_fade_s71",
    "long_fade_qpsk_8db5_s1",
    "long_fade_qpsk_8db5_s2",
    "short_fade_s31",
    "short_fade_s33",
    "short_fade_qpsk_8db5_s1",
    "short_fade_qpsk_8db5_s2",
    "long_fade_return_off_s33",
    "long_fade_return_off_retry0_s33",
    "long_fade_return_off_s40",
    "long_fade_return_off_retry0_s40",
    "long_fade_return_off_s71",
    "long_fade_return_off_retry0_s71",
]

FIRST_SEARCH = [
    "first_search_takes_search",
    "first_search_takes_m_acq",
]


@pytest.mark.parametrize("testcase", WRONG_LINE + NOISE_LINE + LONG_FADE + FIRST_SEARCH)
def test_line_exit(testcase):
    run_top(CASES, testcase)


@pytest.mark.parametrize("testcase", WRONG_LINE_DIVERSITY)
def test_line_exit_diversity(testcase):
    run_diversity_top(CASES, testcase, extra_env={"BGL_NUM_PATHS": "2"})
