from pathlib import Path

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent

# The stream checker flags every token outside a path's grammar, so this bench is built without it.
SOURCES = file_list("common.f") + file_list("div.f") + [
    source for source in file_list("dv/sva/div.f") if source.name != "bgl_div_select_sva.sv"]


def test_div_select_stray():
    run("diversity/select_stray", "bgl_div_select", SOURCES, HERE / "sel_stray_tests.py", "stray_verdict_dropped")
