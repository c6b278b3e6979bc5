from pathlib import Path

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("div.f") + file_list("dv/sva/div.f")


def test_div_select_weight():
    run("diversity/select", "bgl_div_select", SOURCES, HERE / "sel_weight_tests.py",
        "weighted_fade_restart_code_change")
