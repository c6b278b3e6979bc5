import json
import os
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

DURATIONS = Path(__file__).with_name("durations.json")

# a test missing from the table counts as this long, so a new test starts early
UNKNOWN_SECONDS = 60.0

# TESTS OUTSIDE CI
# Each test on the left runs only in make regress. The test on the right runs in make ci and
# checks the same feature with shorter stimulus.
REGRESS = {
    "dv/tests/model/test_model.py::test_rs_encode_matches_galois[255-32]":
        "dv/tests/model/test_model.py::test_rs_encode_matches_galois[33-32]",
}
# bursts of 2,040-byte payloads on the diversity build; the same cases run in make ci on the single-path build
REGRESS.update({
    f"dv/tests/top/test_line_hold.py::test_line_hold_diversity[{case}]":
        f"dv/tests/top/test_line_hold.py::test_line_hold[{case}]"
    for case in ("long_bpsk_reset_s1", "long_bpsk_restart_s2", "long_bpsk_enable_s3", "long_bpsk_blockage_s4",
                 "long_bpsk_cold_return_s6", "long_mixed_s5")
})
# line check verdict rates over 300 blocks, against eight blocks of a carrier and an alias case
REGRESS.update({
    f"dv/tests/acq/test_acq.py::test_line_check_rate[rate_{case}_{esn0}db]":
        "dv/tests/acq/test_acq.py::test_line_check[rate_" + ("8psk_alias_22db]" if "alias" in case
                                                            else "qpsk_carrier_6db]")
    for case in ("bpsk_carrier", "qpsk_carrier", "qpsk_carrier_m8", "8psk_carrier", "8psk_alias", "qpsk_alias_m8",
                 "qpsk_alias")
    for esn0 in (6, 22)
})
# held lines at the lowest Es/N0 of each modulation, more seeds; seeds 1, 2, 5 and 7 run in make ci
REGRESS.update({
    f"dv/tests/top/test_line_hold_low.py::test_line_hold_low[{kind}_{label}_s{seed}]":
        f"dv/tests/top/test_line_hold_low.py::test_line_hold_low[{kind}_{label}_s{first}]"
    for kind, first, seeds in (("cold", 1, (3, 4)), ("warm", 5, (6, 8)))
    for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db") for seed in seeds
})
REGRESS.update({
    f"dv/tests/top/test_line_hold_low.py::test_line_hold_low_diversity[{kind}_{label}_s{seed}]":
        f"dv/tests/top/test_line_hold_low.py::test_line_hold_low[{kind}_{label}_s{seed}]"
    for kind, seed in (("cold", 1), ("warm", 5)) for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db")
})
# longest bursts, orders, events and fades of the line hold; the first case of each kind runs in make ci
LINE_HOLD_LONG = "dv/tests/top/test_line_hold_long.py::test_line_hold_long"
LINE_HOLD_LONG_STAND_INS = {
    "long_qpsk_reset_s21": (), "long_8psk_reset_s22": (),
    "order_in_frame_bpsk_8psk_s23": ("order_in_frame_qpsk_bpsk_s25",),
    "order_in_frame_8psk_bpsk_s24": ("order_in_frame_bpsk_qpsk_s26",),
    "across_restart_qpsk_8psk_s28": ("across_restart_bpsk_qpsk_s27",),
    "across_enable_qpsk_8psk_s29": ("across_enable_8psk_bpsk_s30",),
    "across_warm_qpsk_8psk_s31": ("across_warm_bpsk_qpsk_s32",),
    "long_low_8psk_14db_s41": tuple(f"long_low_8psk_14db_s{seed}" for seed in range(42, 47)) + tuple(
        f"long_low_bpsk_6db_s{seed}" for seed in range(41, 47)),
    "long_low_qpsk_8db5_s42": tuple(f"long_low_qpsk_8db5_s{seed}" for seed in (41, 43, 44, 45, 46)),
    "enable_6787_alternate_s1": tuple(f"enable_6787_alternate_s{seed}" for seed in range(2, 7)) + tuple(
        f"enable_6787_from_idle_{form}_s{seed}" for form in ("alternate", "then_bpsk") for seed in range(1, 4)),
    "enable_6787_then_bpsk_s2": tuple(f"enable_6787_then_bpsk_s{seed}" for seed in (1, 3, 4, 5, 6)),
    "restart_6787_then_bpsk_s1": ("restart_6787_then_bpsk_s2",),
    "fade_bpsk_framed_s53": ("fade_bpsk_framed_s51", "fade_bpsk_framed_s52", "fade_bpsk_framed_s57",
                             "fade_bpsk_framed_s58", "fade_bpsk_framed_s59", "fade_bpsk_framed_s60",
                             "fade_qpsk_framed_s51", "fade_qpsk_framed_s52", "fade_qpsk_framed_s53"),
    "fade_qpsk_reset_s54": ("fade_qpsk_reset_s55", "fade_qpsk_reset_s56", "fade_bpsk_reset_s54", "fade_bpsk_reset_s55",
                            "fade_bpsk_reset_s56"),
    "header_qpsk_s62": ("header_bpsk_s61", "header_8psk_s63"),
    "near_dc_m0006_s72": ("near_dc_p0003_s71",),
    "resume_qpsk_timing_reset_s83": ("resume_bpsk_timing_reset_s81", "resume_bpsk_phase_reset_s82",
                                     "resume_bpsk_timing_framed_s84", "resume_bpsk_short_timing_reset_s85",
                                     "resume_qpsk_timing_late_reset_s86", "resume_bpsk_timing_late_reset_s87"),
}
REGRESS.update({f"{LINE_HOLD_LONG}[{case}]": f"{LINE_HOLD_LONG}[{stand_in}]"
                for stand_in, cases in LINE_HOLD_LONG_STAND_INS.items() for case in cases})
# the diversity build runs two of them in make ci, and every other case in make regress
LINE_HOLD_LONG_DIVERSITY_CI = ("enable_6787_then_bpsk_s2", "across_warm_qpsk_8psk_s31")
REGRESS.update({f"{LINE_HOLD_LONG}_diversity[{case}]": f"{LINE_HOLD_LONG}[{stand_in}]"
                for stand_in, cases in LINE_HOLD_LONG_STAND_INS.items() for case in (stand_in,) + cases
                if case not in LINE_HOLD_LONG_DIVERSITY_CI})
# cold starts of 8PSK with M_acq = 8 and the reset search, and right lines kept to their first UW at the lowest
# Es/N0; one case of each kind runs in make ci, and the customer's case on both builds
COLD_LINE = "dv/tests/top/test_cold_line.py::test_cold_line"
COLD_LINE_STAND_INS = {
    "cold_line_customer": tuple(f"cold_line_8psk_14db_long_s{seed}" for seed in range(1, 7)),
    "cold_line_8psk_14db_short_s4": tuple(f"cold_line_8psk_14db_short_s{seed}" for seed in (1, 2, 3, 5, 6)),
    "cold_line_8psk_10db_short_s2": tuple(f"cold_line_8psk_10db_{form}_s{seed}" for form in ("long", "short")
                                          for seed in range(1, 7) if (form, seed) != ("short", 2)),
    "right_line_bpsk_6db_uw_2676_s1": tuple(f"right_line_{label}_uw_{uw}_s{seed}" for label in ("bpsk_6db", "qpsk_8db5")
                                            for uw in (2076, 2676, 3676) for seed in range(1, 4)
                                            if (label, uw, seed) != ("bpsk_6db", 2676, 1)),
    "right_line_8psk_14db_uw_2076_s1": tuple(f"right_line_8psk_14db_uw_{uw}_s{seed}" for uw in (2076, 2676, 3676)
                                             for seed in range(1, 4) if (uw, seed) != (2076, 1)),
}
REGRESS.update({f"{COLD_LINE}[{case}]": f"{COLD_LINE}[{stand_in}]"
                for stand_in, cases in COLD_LINE_STAND_INS.items() for case in cases})
REGRESS.update({f"{COLD_LINE}_diversity[{case}]": f"{COLD_LINE}[{stand_in}]"
                for stand_in, cases in COLD_LINE_STAND_INS.items() for case in (stand_in,) + cases
                if case != "cold_line_customer"})

# lost UWs over half the sequence range, more seeds; seed 1 runs in make ci on both builds
REGRESS.update({
    f"dv/tests/top/test_flywheel.py::test_flywheel_long_gap{build}[{seed}]":
        f"dv/tests/top/test_flywheel.py::test_flywheel_long_gap{build}[1]"
    for build in ("", "_diversity") for seed in (2, 3, 4)
})

# Carrier on burst-rate lines of other spacings and modulations, and the other controls. make ci runs the
# customer's bursts at +1/352 Rs, and at -1/352 Rs on the diversity build, 8PSK bursts on their first line,
# and the carrier at DC and half-way between two lines.
DC_LINE = "dv/tests/top/test_dc_line.py::test_dc_line"
REGRESS.update({f"{DC_LINE}[{case}]": f"{DC_LINE}[{stand_in}]" for case, stand_in in (
    ("line_qpsk_m1_s12", "line_qpsk_p1_s11"), ("line_qpsk_p2_s13", "line_qpsk_p1_s11"),
    ("line_qpsk_96_p1_s14", "line_qpsk_p1_s11"), ("line_qpsk_24_m1_s15", "line_qpsk_p1_s11"),
    ("line_bpsk_p1_s16", "line_qpsk_p1_s11"), ("control_qpsk_p5e5_s22", "control_qpsk_dc_s21"),
    ("control_qpsk_held_p1_s24", "control_qpsk_between_s23"))})
REGRESS[f"{DC_LINE}_diversity[line_qpsk_p1_s11]"] = f"{DC_LINE}_diversity[line_qpsk_m1_s12]"

COLLECTED = set()


def pytest_addoption(parser):
    parser.addoption("--longest-first", action="store_true",
                     help="start the slowest builds and the longest tests first (durations.json); "
                          "with xdist use --dist load --maxschedchunk 1")


def pytest_configure(config):
    config.addinivalue_line("markers", "regress: runs in make regress only, a shorter test stands in for it in make ci")


def pytest_itemcollected(item):
    COLLECTED.add(item.nodeid)
    if item.nodeid in REGRESS:
        item.add_marker(pytest.mark.regress)


# A renamed test would silently leave the table, so every name in it must still be collected
# wherever its whole file is.
@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(config, items):
    files = {name.split("::")[0] for name in COLLECTED} if not any("::" in arg for arg in config.args) else set()
    stale = [name for pair in REGRESS.items() for name in pair
             if name.split("::")[0] in files and name not in COLLECTED]
    stand_ins_outside_ci = [name for name in REGRESS.values() if name in REGRESS]
    if stale or stand_ins_outside_ci:
        raise pytest.UsageError(f"conftest.py REGRESS: tests not collected {stale}, "
                                f"stand-ins that are themselves outside CI {stand_ins_outside_ci}")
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
